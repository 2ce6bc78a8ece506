# TAP and register bridge unit testbench, one binary and two clock phases

ROOT      ?= $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/tap
VERILATOR ?= verilator
JOBS      ?= 1
SEED      ?= 1
PHASE_SEED ?= 7
PHASES    ?= fixed_phase random_phase

RTL = $(ROOT)/rtl/pkg/cmb_pkg.sv $(ROOT)/rtl/cfg/default/cmb_cfg_pkg.sv \
      $(ROOT)/rtl/prim/cmb_sync.sv $(ROOT)/rtl/prim/cmb_rst_sync.sv $(ROOT)/rtl/prim/cmb_async_rst_sync.sv \
      $(addprefix $(ROOT)/rtl/core/,cmb_tap_ctrl.sv cmb_tap_regs.sv cmb_bridge_tck.sv \
        cmb_bridge_core.sv cmb_tap_access.sv)

# The procedural bench needs blocking assignments in clocked blocks, and its
# scan tasks return whole registers of which a test reads only some bits.
# Verilator's C++ is compiled as one file (VM_PARALLEL_BUILDS=0) at -Og. One
# file needs no precompiled headers. At -O0 the build is a third shorter, but
# the two runs take four times as long, which costs as much as it saves.
# Verilator's gate optimization is left out (-fno-gate), because on this bench
# it takes three quarters of Verilator's own time and changes only a few wires
# of the model.
VFLAGS = --binary --timing --assert -Wall -Wno-BLKSEQ -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM --timescale 1ps/1ps \
         --no-sched-zero-delay --top-module tb_tap -O2 --x-initial unique --x-assign unique \
         -fno-gate -j $(JOBS) -MAKEFLAGS "VM_PARALLEL_BUILDS=0 OPT_FAST=-Og OPT_GLOBAL=-Og"

# Every run is stopped after RUN_LIMIT seconds of wall-clock time. Its log ends
# with its exit status, and scripts/summarize.sh judges it.
RUN_LIMIT ?= 1800
RUN       := $(ROOT)/scripts/run_limited.sh $(RUN_LIMIT)

.PHONY: test build clean

test: $(addprefix $(BUILD_DIR)/,$(addsuffix .log,$(PHASES)))
	@$(ROOT)/scripts/summarize.sh $^

build: $(BUILD_DIR)/obj/Vtb_tap

$(BUILD_DIR)/obj/Vtb_tap: tb_tap.sv $(RTL)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) -Mdir $(@D) $(RTL) tb_tap.sv > $(@D)/verilate.log 2>&1 \
	  || (cat $(@D)/verilate.log; echo "BUILD FAILED"; exit 1)

$(BUILD_DIR)/fixed_phase.log: $(BUILD_DIR)/obj/Vtb_tap
	@rm -f $@; $(RUN) $@ $< +seed=$(SEED) +phase_ps=0 +verilator+rand+reset+2 +verilator+seed+$(SEED)

$(BUILD_DIR)/random_phase.log: $(BUILD_DIR)/obj/Vtb_tap
	@rm -f $@; $(RUN) $@ $< +seed=$(PHASE_SEED) +random_phase +verilator+rand+reset+2 \
	  +verilator+seed+$(PHASE_SEED)

clean:
	rm -rf $(BUILD_DIR)
