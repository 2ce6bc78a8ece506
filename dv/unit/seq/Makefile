# Sequencer unit testbench, one binary per build

ROOT      ?= $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/seq
VERILATOR ?= verilator
JOBS      ?= 1
BUILDS    ?= default max

RTL = $(ROOT)/rtl/pkg/cmb_pkg.sv $(ROOT)/rtl/cfg/$(1)/cmb_cfg_pkg.sv $(ROOT)/rtl/prim/cmb_ram_sp.sv \
      $(addprefix $(ROOT)/rtl/core/,cmb_alg_rom.sv cmb_seq_fetch.sv cmb_seq_loop.sv cmb_seq_elem.sv \
        cmb_sequencer.sv)

# Verilator's C++ is compiled as one file (VM_PARALLEL_BUILDS=0) at -O0. One
# file needs no precompiled headers, and every run here takes seconds, so the
# optimizer would cost more build time than it saves.
VFLAGS = --binary --timing --assert -Wall -Wno-UNUSEDPARAM --top-module cmb_seq_tb -O2 \
         -j $(JOBS) -MAKEFLAGS "VM_PARALLEL_BUILDS=0 OPT_FAST=-O0 OPT_GLOBAL=-Og"

# Every run is stopped after RUN_LIMIT seconds of wall-clock time. Its log ends
# with its exit status, and scripts/summarize.sh judges it.
RUN_LIMIT ?= 1800
RUN       := $(ROOT)/scripts/run_limited.sh $(RUN_LIMIT)

.PHONY: test build clean
.SECONDARY:

test: $(addprefix $(BUILD_DIR)/,$(addsuffix .log,$(BUILDS)))
	@$(ROOT)/scripts/summarize.sh $^

build: $(addprefix $(BUILD_DIR)/,$(addsuffix /Vcmb_seq_tb,$(BUILDS)))

$(BUILD_DIR)/%/Vcmb_seq_tb: cmb_seq_tb.sv $(call RTL,%)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) -Mdir $(@D) $(call RTL,$*) cmb_seq_tb.sv > $(@D)/verilate.log 2>&1 \
	  || (cat $(@D)/verilate.log; echo "BUILD FAILED"; exit 1)

$(BUILD_DIR)/%.log: $(BUILD_DIR)/%/Vcmb_seq_tb
	@rm -f $@; $(RUN) $@ $<

clean:
	rm -rf $(BUILD_DIR)
