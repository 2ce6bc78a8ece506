# Memory wrapper unit testbench, one binary per build and instance index

ROOT        ?= $(abspath ../../..)
BUILD_DIR   ?= $(ROOT)/build/wrap
VERILATOR   ?= verilator
JOBS        ?= 1
SEED        ?= 1

DEFAULT_IDX ?= 0 1 2 3 4 5 6 7
MAX_IDX     ?= 0 4 5 10 16 25 26 31
LEAN_IDX    ?= 2

RTL = $(ROOT)/rtl/pkg/cmb_pkg.sv $(ROOT)/rtl/cfg/$(1)/cmb_cfg_pkg.sv \
      $(wildcard $(ROOT)/rtl/prim/*.sv) $(wildcard $(ROOT)/rtl/wrap/*.sv)
TB  = cmb_wrap_tb_mem.sv cmb_wrap_tb.sv

# The bench assigns with blocking statements in its clocked checker and slices
# wider random words (BLKSEQ, UNUSEDSIGNAL), and one wrapper leaves most package
# constants unused (UNUSEDPARAM). The RTL itself is linted without these waivers.
# Verilator's C++ is compiled as one file (VM_PARALLEL_BUILDS=0) at -Og. One
# file needs no precompiled headers, which took a third of each build. -O0
# builds faster but runs the long benches four times slower, and -O1 or -O2
# cost more build than they save in the 64K-word run.
VFLAGS = --binary --timing --assert -Wall -Wno-BLKSEQ -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
         --top-module cmb_wrap_tb -O2 --x-initial unique --x-assign unique \
         -j $(JOBS) -MAKEFLAGS "VM_PARALLEL_BUILDS=0 OPT_FAST=-Og OPT_GLOBAL=-Og"

RUNS = $(foreach i,$(DEFAULT_IDX),default_$(i)) $(foreach i,$(MAX_IDX),max_$(i)) \
       $(foreach i,$(LEAN_IDX),lean_$(i))

# Every run is stopped after RUN_LIMIT seconds of wall-clock time. Its log ends
# with its exit status, and scripts/summarize.sh judges it.
RUN_LIMIT ?= 1800
RUN       := $(ROOT)/scripts/run_limited.sh $(RUN_LIMIT)

.PHONY: test build clean
.SECONDARY:

test: $(addprefix $(BUILD_DIR)/,$(addsuffix .log,$(RUNS)))
	@$(ROOT)/scripts/summarize.sh $^

build: $(addprefix $(BUILD_DIR)/,$(addsuffix /Vcmb_wrap_tb,$(RUNS)))

$(BUILD_DIR)/%/Vcmb_wrap_tb: $(TB) $(wildcard $(ROOT)/rtl/wrap/*.sv) $(ROOT)/rtl/pkg/cmb_pkg.sv \
                           $(wildcard $(ROOT)/rtl/cfg/*/cmb_cfg_pkg.sv)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) -GINST_IDX=$(lastword $(subst _, ,$*)) -GSEED=$(SEED) \
	  -Mdir $(@D) $(call RTL,$(firstword $(subst _, ,$*))) $(TB) > $(@D)/verilate.log 2>&1 \
	  || (cat $(@D)/verilate.log; echo "BUILD FAILED"; exit 1)

$(BUILD_DIR)/%.log: $(BUILD_DIR)/%/Vcmb_wrap_tb
	@rm -f $@; $(RUN) $@ $< +verilator+rand+reset+2 +verilator+seed+$(SEED)

clean:
	rm -rf $(BUILD_DIR)/default_* $(BUILD_DIR)/max_* $(BUILD_DIR)/lean_*
