# Unit tests of the fail collector, one binary per build
ROOT      ?= $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/diag
VERILATOR ?= verilator
JOBS      ?= 1
SEED      ?= 1
BUILDS    ?= default lean max

# Testbench style (initialized variables, blocking model updates, unused
# fields) is waived here; the RTL is linted on its own with full -Wall.
# Loops over the instances stay loops, which builds the 32-instance bench in
# about a minute instead of ten.
# Verilator's C++ is compiled as one file (VM_PARALLEL_BUILDS=0) at -O0. One
# file needs no precompiled headers, and every run here takes seconds, so the
# optimizer would cost more build time than it saves.
VFLAGS := --binary --timing --assert -Wall -Wno-UNUSEDPARAM -Wno-PROCASSINIT -Wno-BLKSEQ \
          -Wno-IMPLICITSTATIC -Wno-UNUSEDSIGNAL -Wno-INITIALDLY --unroll-count 4 \
          --top-module cmb_collector_tb \
          -j $(JOBS) -MAKEFLAGS "VM_PARALLEL_BUILDS=0 OPT_FAST=-O0 OPT_GLOBAL=-Og"
RTL = $(ROOT)/rtl/pkg/cmb_pkg.sv $(ROOT)/rtl/cfg/$(1)/cmb_cfg_pkg.sv $(ROOT)/rtl/prim/cmb_fifo.sv \
      $(ROOT)/rtl/diag/cmb_fail_log.sv $(ROOT)/rtl/diag/cmb_collector.sv

# Every run is stopped after RUN_LIMIT seconds of wall-clock time. Its log ends
# with its exit status, and scripts/summarize.sh judges it.
RUN_LIMIT ?= 1800
RUN       := $(ROOT)/scripts/run_limited.sh $(RUN_LIMIT)

.PHONY: test
.SECONDARY:

test: $(addprefix $(BUILD_DIR)/,$(addsuffix .log,$(BUILDS)))
	@$(ROOT)/scripts/summarize.sh $^

$(BUILD_DIR)/%/Vcmb_collector_tb: cmb_collector_tb.sv $(ROOT)/rtl/diag/cmb_collector.sv \
  $(ROOT)/rtl/diag/cmb_fail_log.sv $(ROOT)/rtl/prim/cmb_fifo.sv $(ROOT)/rtl/pkg/cmb_pkg.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) -GSEED=$(SEED) -Mdir $(@D) $(call RTL,$*) cmb_collector_tb.sv \
	  > $(@D)/verilate.log 2>&1 || (cat $(@D)/verilate.log; echo "BUILD FAILED"; exit 1)

$(BUILD_DIR)/%.log: $(BUILD_DIR)/%/Vcmb_collector_tb
	@rm -f $@; $(RUN) $@ $< +verilator+quiet +verilator+rand+reset+2 +verilator+seed+$(SEED)
