# Unit tests of the register file, APB slave, scheduler and fabric
ROOT      ?= $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/ctrl
VERILATOR ?= verilator
JOBS      ?= 1
# Testbench style (initialized variables, blocking counters, unused monitor
# outputs) is waived here; the RTL is linted on its own with full -Wall.
# Verilator's C++ is compiled at -Og, which cuts the build by a third to a half
# against the default -Os at the same run time. JOBS sets the C++ jobs when no
# parent make shares its jobserver.
# The precompiled headers are deleted after the link, because they fill nearly
# all of the build folder and are read only while compiling.
VFLAGS    := --binary --timing --assert -Wall -Wno-UNUSEDPARAM -Wno-PROCASSINIT \
             -Wno-BLKSEQ -Wno-IMPLICITSTATIC -Wno-UNUSEDSIGNAL \
             -j $(JOBS) -MAKEFLAGS "OPT_FAST=-Og OPT_SLOW=-O0 OPT_GLOBAL=-Og"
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
	@rm -f $(BUILD_DIR)/$(1)_$(2)/*.gch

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
