# Primitive wrapper unit testbench

ROOT      ?= $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/prim
VERILATOR ?= verilator
JOBS      ?= 1

# The procedural bench uses blocking assignments and initialized variables.
# Verilator's C++ is compiled as one file (VM_PARALLEL_BUILDS=0) at -O0. One
# file needs no precompiled headers, and every run here takes seconds, so the
# optimizer would cost more build time than it saves.
VFLAGS = --binary --timing --assert -Wall -Wno-BLKSEQ -Wno-UNUSEDSIGNAL -Wno-PROCASSINIT \
         --top-module tb_prim -O2 -j $(JOBS) -MAKEFLAGS "VM_PARALLEL_BUILDS=0 OPT_FAST=-O0 OPT_GLOBAL=-Og"

# Every run is stopped after RUN_LIMIT seconds of wall-clock time. Its log ends
# with its exit status, and scripts/summarize.sh judges it.
RUN_LIMIT ?= 1800
RUN       := $(ROOT)/scripts/run_limited.sh $(RUN_LIMIT)

.PHONY: test

test: $(BUILD_DIR)/prim.log
	@$(ROOT)/scripts/summarize.sh $<

$(BUILD_DIR)/obj/Vtb_prim: tb_prim.sv $(wildcard $(ROOT)/rtl/prim/*.sv)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) -Mdir $(@D) $(wildcard $(ROOT)/rtl/prim/*.sv) tb_prim.sv > $(@D)/verilate.log 2>&1 \
	  || (cat $(@D)/verilate.log; echo "BUILD FAILED"; exit 1)

$(BUILD_DIR)/prim.log: $(BUILD_DIR)/obj/Vtb_prim
	@rm -f $@; $(RUN) $@ $<
