# Primitive wrapper unit testbench

ROOT      ?= $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/prim
VERILATOR ?= verilator
JOBS      ?= 1

# The procedural bench uses blocking assignments and initialized variables.
# Verilator's C++ is compiled at -Og, which cuts the build by a third to a half
# against the default -Os at the same run time. JOBS sets the C++ jobs when no
# parent make shares its jobserver.
# The precompiled headers are deleted after the link, because they fill nearly
# all of the build folder and are read only while compiling.
VFLAGS = --binary --timing --assert -Wall -Wno-BLKSEQ -Wno-UNUSEDSIGNAL -Wno-PROCASSINIT \
         --top-module tb_prim -O2 -j $(JOBS) -MAKEFLAGS "OPT_FAST=-Og OPT_SLOW=-O0 OPT_GLOBAL=-Og"

.PHONY: test

test: $(BUILD_DIR)/prim.log
	@grep -E '^FAIL' $< || true
	@grep -E '^[0-9]+ passed, [0-9]+ failed$$' $< | tail -n 1
	@grep -qE '^[0-9]+ passed, 0 failed$$' $<

$(BUILD_DIR)/obj/Vtb_prim: tb_prim.sv $(wildcard $(ROOT)/rtl/prim/*.sv)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) -Mdir $(@D) $(wildcard $(ROOT)/rtl/prim/*.sv) tb_prim.sv > $(@D)/verilate.log 2>&1 \
	  || (cat $(@D)/verilate.log; echo "BUILD FAILED"; exit 1)
	@rm -f $(@D)/*.gch

# A run whose binary stops early has no summary line and counts as one failure.
$(BUILD_DIR)/prim.log: $(BUILD_DIR)/obj/Vtb_prim
	@$< > $@ 2>&1 || true
	@grep -qE '^[0-9]+ passed, [0-9]+ failed$$' $@ || echo "0 passed, 1 failed" >> $@
