# Unit tests of the register file, APB slave, scheduler and fabric
ROOT      ?= ../../..
BUILD_DIR ?= $(ROOT)/build/ctrl
VERILATOR ?= verilator
# Testbench style (initialized variables, blocking counters, unused monitor
# outputs) is waived here; the RTL is linted on its own with full -Wall.
VFLAGS    := --binary --timing --assert -Wall -Wno-UNUSEDPARAM -Wno-PROCASSINIT \
             -Wno-BLKSEQ -Wno-IMPLICITSTATIC -Wno-UNUSEDSIGNAL -j 4
PRIM      := $(wildcard $(ROOT)/rtl/prim/*.sv)
CORE      := $(ROOT)/rtl/core

RF_SRC    := $(CORE)/cmb_regfile.sv $(CORE)/cmb_apb_slave.sv
SCHED_SRC := $(CORE)/cmb_scheduler.sv
FAB_SRC   := $(CORE)/cmb_fabric.sv

# sim(testbench, build, sources)
define sim
$(BUILD_DIR)/$(1)_$(2)/V$(1): $(1).sv $(3) $(ROOT)/rtl/cfg/$(2)/cmb_cfg_pkg.sv $(ROOT)/rtl/pkg/cmb_pkg.sv
	$(VERILATOR) $(VFLAGS) --top-module $(1) -Mdir $(BUILD_DIR)/$(1)_$(2) \
	  $(ROOT)/rtl/pkg/cmb_pkg.sv $(ROOT)/rtl/cfg/$(2)/cmb_cfg_pkg.sv $(PRIM) $(3) $(1).sv

run-$(1)-$(2): $(BUILD_DIR)/$(1)_$(2)/V$(1)
	@$$< +verilator+quiet > $(BUILD_DIR)/$(1)_$(2).log 2>&1; \
	  grep -E '^FAIL' $(BUILD_DIR)/$(1)_$(2).log; \
	  echo "$(1) $(2): `grep -E '^[0-9]+ passed' $(BUILD_DIR)/$(1)_$(2).log`"
	@grep -qE '^[0-9]+ passed, 0 failed$$$$' $(BUILD_DIR)/$(1)_$(2).log

RUNS += run-$(1)-$(2)
endef

$(eval $(call sim,tb_ctrl_regfile,default,$(RF_SRC)))
$(eval $(call sim,tb_ctrl_regfile,lean,$(RF_SRC)))
$(eval $(call sim,tb_ctrl_scheduler,default,$(SCHED_SRC)))
$(eval $(call sim,tb_ctrl_scheduler,lean,$(SCHED_SRC)))
$(eval $(call sim,tb_ctrl_scheduler,max,$(SCHED_SRC)))
$(eval $(call sim,tb_ctrl_fabric,default,$(FAB_SRC)))
$(eval $(call sim,tb_ctrl_fabric,max,$(FAB_SRC)))

.PHONY: test $(RUNS)
test: $(RUNS)
