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
	@rm -f $(@D)/*.gch

$(BUILD_DIR)/prim.log: $(BUILD_DIR)/obj/Vtb_prim
	@rm -f $@; $(RUN) $@ $<
