# Unit tests of the register file, APB slave, scheduler and fabric
ROOT      ?= $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/ctrl
VERILATOR ?= verilator
JOBS      ?= 1
# Testbench style (initialized variables, blocking counters, unused monitor
# outputs) is waived here; the RTL is linted on its own with full -Wall.
# Verilator's C++ is compiled as one file (VM_PARALLEL_BUILDS=0) at -O0. One
# file needs no precompiled headers, and every run here takes seconds, so the
# optimizer would cost more build time than it saves.
VFLAGS    := --binary --timing --assert -Wall -Wno-UNUSEDPARAM -Wno-PROCASSINIT \
             -Wno-BLKSEQ -Wno-IMPLICITSTATIC -Wno-UNUSEDSIGNAL \
             -j $(JOBS) -MAKEFLAGS "VM_PARALLEL_BUILDS=0 OPT_FAST=-O0 OPT_GLOBAL=-Og"
PRIM      := $(wildcard $(ROOT)/rtl/prim/*.sv)
CORE      := $(ROOT)/rtl/core

RF_SRC    := $(CORE)/cmb_regfile.sv $(CORE)/cmb_apb_slave.sv
SCHED_SRC := $(CORE)/cmb_scheduler.sv
FAB_SRC   := $(CORE)/cmb_fabric.sv

# Every run is stopped after RUN_LIMIT seconds of wall-clock time. Its log ends
# with its exit status, and scripts/summarize.sh judges it.
RUN_LIMIT ?= 1800
RUN       := $(ROOT)/scripts/run_limited.sh $(RUN_LIMIT)

# sim(testbench, build, sources)
define sim
$(BUILD_DIR)/$(1)_$(2)/V$(1): $(1).sv $(3) $(ROOT)/rtl/cfg/$(2)/cmb_cfg_pkg.sv $(ROOT)/rtl/pkg/cmb_pkg.sv
	@mkdir -p $(BUILD_DIR)
	$(VERILATOR) $(VFLAGS) --top-module $(1) -Mdir $(BUILD_DIR)/$(1)_$(2) \
	  $(ROOT)/rtl/pkg/cmb_pkg.sv $(ROOT)/rtl/cfg/$(2)/cmb_cfg_pkg.sv $(PRIM) $(3) $(1).sv \
	  > $(BUILD_DIR)/$(1)_$(2).verilate.log 2>&1 || (cat $(BUILD_DIR)/$(1)_$(2).verilate.log; echo "BUILD FAILED"; exit 1)

$(BUILD_DIR)/$(1)_$(2).log: $(BUILD_DIR)/$(1)_$(2)/V$(1)
	@rm -f $$@; $(RUN) $$@ $$< +verilator+quiet

RUNS += $(BUILD_DIR)/$(1)_$(2).log
endef

$(eval $(call sim,tb_ctrl_regfile,default,$(RF_SRC)))
$(eval $(call sim,tb_ctrl_regfile,lean,$(RF_SRC)))
$(eval $(call sim,tb_ctrl_regfile,max,$(RF_SRC)))
$(eval $(call sim,tb_ctrl_scheduler,default,$(SCHED_SRC)))
$(eval $(call sim,tb_ctrl_scheduler,lean,$(SCHED_SRC)))
$(eval $(call sim,tb_ctrl_scheduler,max,$(SCHED_SRC)))
$(eval $(call sim,tb_ctrl_fabric,default,$(FAB_SRC)))
$(eval $(call sim,tb_ctrl_fabric,max,$(FAB_SRC)))

# ONLY limits the runs to names containing one of its words (for example tb_ctrl_regfile_default).
ONLY ?=
ifneq ($(strip $(ONLY)),)
RUNS := $(foreach run,$(RUNS),$(if $(strip $(foreach word,$(ONLY),$(findstring $(word),$(run)))),$(run)))
endif

.PHONY: test
.SECONDARY:

test: $(RUNS)
	@$(ROOT)/scripts/summarize.sh $^
