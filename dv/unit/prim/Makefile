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

.PHONY: test

test: $(BUILD_DIR)/prim.log
	@grep -E '^FAIL' $< || true
	@grep -E '^[0-9]+ passed, [0-9]+ failed$$' $< | tail -n 1
	@grep -qE '^[0-9]+ passed, 0 failed$$' $<

$(BUILD_DIR)/obj/Vtb_prim: tb_prim.sv $(wildcard $(ROOT)/rtl/prim/*.sv)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) -Mdir $(@D) $(wildcard $(ROOT)/rtl/prim/*.sv) tb_prim.sv > $(@D)/verilate.log 2>&1 \
	  || (cat $(@D)/verilate.log; echo "BUILD FAILED"; exit 1)

# A run whose binary stops early has no summary line and counts as one failure.
$(BUILD_DIR)/prim.log: $(BUILD_DIR)/obj/Vtb_prim
	@$< > $@ 2>&1 || true
	@grep -qE '^[0-9]+ passed, [0-9]+ failed$$' $@ || echo "0 passed, 1 failed" >> $@
