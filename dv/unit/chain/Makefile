# Unit tests of the repair chain: controller, command tree and segments
ROOT      ?= $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/chain
VERILATOR ?= verilator
JOBS      ?= 1
# Testbench style (initialized variables, blocking counters) is waived here;
# the RTL is linted on its own with full -Wall.
# Verilator's C++ is compiled as one file (VM_PARALLEL_BUILDS=0) at -O0. One
# file needs no precompiled headers, and every run here takes seconds, so the
# optimizer would cost more build time than it saves.
VFLAGS    := --binary --timing --assert -Wall -Wno-UNUSEDPARAM -Wno-PROCASSINIT \
             -Wno-BLKSEQ -Wno-IMPLICITSTATIC -Wno-UNUSEDSIGNAL \
             -j $(JOBS) -MAKEFLAGS "VM_PARALLEL_BUILDS=0 OPT_FAST=-O0 OPT_GLOBAL=-Og"
PRIM      := $(ROOT)/rtl/prim/cmb_keep_reg.sv
REPAIR    := $(ROOT)/rtl/repair
CHAIN_SRC := $(REPAIR)/cmb_repair_seg.sv $(REPAIR)/cmb_chain_tree.sv $(REPAIR)/cmb_chain_ctrl.sv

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
	@grep -E '^FIGURES' $$@ | sed 's/^/$(1) $(2): /' || true

RUNS += $(BUILD_DIR)/$(1)_$(2).log
endef

$(eval $(call sim,tb_chain,default,$(CHAIN_SRC)))
$(eval $(call sim,tb_chain,max,$(CHAIN_SRC)))
$(eval $(call sim,tb_chain,pnr,$(CHAIN_SRC)))

# ONLY limits the runs to names containing one of its words (for example tb_chain_default).
ONLY ?=
ifneq ($(strip $(ONLY)),)
RUNS := $(foreach run,$(RUNS),$(if $(strip $(foreach word,$(ONLY),$(findstring $(word),$(run)))),$(run)))
endif

.PHONY: test
.SECONDARY:
.DEFAULT_GOAL := test

test: $(RUNS)
	@$(ROOT)/scripts/summarize.sh $^
