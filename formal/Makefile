# Formal proofs and the random benches of their wrappers

ROOT      ?= $(abspath ..)
BUILD_DIR ?= $(ROOT)/build/formal
SBY       ?= sby
VERILATOR ?= verilator
export TMPDIR := /tmp

# Longest first, so that the two jobs finish together
PROOFS := seq fuse_walk chain bridge collector fabric fabric_tree hold hold_tree fifo regfile fuse_port

# RTL of each wrapper, in compile order
RTL_fifo      := rtl/prim/cmb_fifo.sv
RTL_regfile   := rtl/pkg/cmb_pkg.sv rtl/cfg/default/cmb_cfg_pkg.sv rtl/core/cmb_regfile.sv
RTL_fuse_port := rtl/pkg/cmb_pkg.sv rtl/repair/cmb_fuse_pkg.sv rtl/repair/cmb_fuse_port.sv
RTL_bridge    := rtl/pkg/cmb_pkg.sv rtl/prim/cmb_sync.sv rtl/prim/cmb_rst_sync.sv \
                 rtl/core/cmb_bridge_tck.sv rtl/core/cmb_bridge_core.sv
RTL_collector := rtl/pkg/cmb_pkg.sv formal/cmb_cfg_pkg.sv rtl/prim/cmb_fifo.sv \
                 rtl/diag/cmb_fail_log.sv rtl/diag/cmb_collector.sv
RTL_fabric    := rtl/pkg/cmb_pkg.sv formal/cfg_nine/cmb_cfg_pkg.sv rtl/prim/cmb_keep_reg.sv \
                 rtl/core/cmb_fabric.sv
RTL_fabric_tree := rtl/pkg/cmb_pkg.sv formal/cfg_nine/cmb_cfg_pkg.sv rtl/prim/cmb_keep_reg.sv \
                 rtl/prim/cmb_fanout_tree.sv rtl/prim/cmb_or_tree.sv
RTL_hold      := rtl/pkg/cmb_pkg.sv formal/cfg_two/cmb_cfg_pkg.sv rtl/prim/cmb_keep_reg.sv \
                 rtl/prim/cmb_fifo.sv rtl/core/cmb_fabric.sv rtl/wrap/cmb_wrap_fifo.sv
RTL_hold_tree := $(subst cfg_two,cfg_nine,$(RTL_hold))
RTL_fuse_walk := rtl/pkg/cmb_pkg.sv rtl/cfg/default/cmb_cfg_pkg.sv rtl/repair/cmb_fuse_pkg.sv \
                 rtl/repair/cmb_fuse_port.sv rtl/repair/cmb_fuse_walk.sv
RTL_chain     := rtl/pkg/cmb_pkg.sv formal/cfg_chain/cmb_cfg_pkg.sv rtl/prim/cmb_keep_reg.sv \
                 rtl/repair/cmb_repair_ctrl.sv rtl/repair/cmb_chain_ctrl.sv \
                 rtl/repair/cmb_chain_tree.sv rtl/repair/cmb_repair_seg.sv
# The sequencer bench runs programs from the real microcode store. The proof
# replaces the store with formal/cmb_ram_sp_any.sv, whose reads return any word.
RTL_seq       := rtl/pkg/cmb_pkg.sv rtl/cfg/default/cmb_cfg_pkg.sv rtl/prim/cmb_ram_sp.sv \
                 rtl/core/cmb_alg_rom.sv rtl/core/cmb_seq_fetch.sv rtl/core/cmb_seq_loop.sv \
                 rtl/core/cmb_seq_elem.sv rtl/core/cmb_sequencer.sv

# Wrapper of each proof whose name differs from it
FV_hold_tree := hold

# Tasks of each proof that has more than one
TASKS_seq := prove replay

# Activity flags of each wrapper that has more than four
EVENTS_seq         := 7
EVENTS_collector   := 5
EVENTS_fabric_tree := 5
EVENTS_chain       := 6

# Bench options. The bridge bench repeats its reset window, in which both
# clocks run, so that the ghost watches a new command after each one.
ARGS_bridge := +period=5000 +reset_cycles=40

# Wall-clock limit of a bench run, in seconds
SIM_LIMIT ?= 1800

# The procedural bench uses blocking assignments, initialized variables, and
# only the low stimulus bits of a wrapper.
VFLAGS := --binary --timing --assert -Wall -Wno-BLKSEQ -Wno-PROCASSINIT -Wno-UNUSEDSIGNAL \
          --top-module cmb_fv_bench -O2

.PHONY: all $(addprefix prove-,$(PROOFS)) $(addprefix sim-,$(PROOFS))

# Every proof and every bench is one case. A case that cannot run fails.
all:
	@mkdir -p $(BUILD_DIR)
	@rm -f $(BUILD_DIR)/*.result $(BUILD_DIR)/*.log
	-@$(MAKE) --no-print-directory -k $(addprefix prove-,$(PROOFS)) $(addprefix sim-,$(PROOFS))
	@cd $(BUILD_DIR) && passed=0; failed=0; \
	  for name in $(addprefix prove-,$(PROOFS)) $(addprefix sim-,$(PROOFS)); do \
	    line=$$(cat $$name.result 2>/dev/null); \
	    case "$$line" in \
	      PASS*) passed=$$((passed + 1));; \
	      FAIL*) failed=$$((failed + 1));; \
	      *) failed=$$((failed + 1)); line="FAIL $$name (no result)";; \
	    esac; \
	    echo "$$line"; \
	  done; \
	  echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# PROOFS
# sby writes a file named after its verdict into the work folder. Only PASS
# passes, so a counterexample, an error and a time-out all fail. A proof with
# tasks runs them one after the other and passes only if each one does. Its
# log holds the logs of all tasks. Tasks of the .sby file that differ from
# TASKS_<proof> fail the proof, because a task left out would never run.
$(addprefix prove-,$(PROOFS)): prove-%:
	@mkdir -p $(BUILD_DIR)
	@rm -rf $(BUILD_DIR)/$* $(BUILD_DIR)/$*.sby.log $(addprefix $(BUILD_DIR)/$*_,$(TASKS_$*))
	@tasks=$$(cd $(ROOT)/formal && $(SBY) --dumptasks cmb_$*.sby | sort | xargs); \
	  [ "$$tasks" = "$$(echo $(TASKS_$*) | tr ' ' '\n' | sort | xargs)" ] || { \
	    echo "FAIL $@ (tasks of cmb_$*.sby: $${tasks:-none}, TASKS_$*: $(or $(TASKS_$*),none))" \
	      > $(BUILD_DIR)/$@.result; exit 1; }
	@cd $(ROOT)/formal && verdict=PASS; notes=; \
	  for task in $(or $(TASKS_$*),-); do \
	    if [ $$task = - ]; then task=; work=$(BUILD_DIR)/$*; else work=$(BUILD_DIR)/$*_$$task; fi; \
	    $(SBY) -f -d $$work cmb_$*.sby $$task < /dev/null > $$work.sby.log 2>&1; \
	    status=$$(grep -oE 'DONE \([A-Z]+' $$work.sby.log | tail -n 1 | cut -c7-); \
	    if [ ! -f $$work/PASS ] || [ "$$status" != PASS ]; then verdict=FAIL; fi; \
	    seconds=$$(sed -nE 's/.*Elapsed clock time.*\(([0-9]+)\)/\1/p' $$work.sby.log | tail -n 1); \
	    notes="$$notes$${notes:+; }$${task:+$$task }$${status:-no verdict}, $${seconds:-?} s"; \
	    if [ -n "$$task" ]; then cat $$work.sby.log >> $(BUILD_DIR)/$*.sby.log; fi; \
	  done; \
	  echo "$$verdict $@ ($$notes)" > $(BUILD_DIR)/$@.result

# BENCHES
# A bench passes with its PASS line and a clean end (scripts/summarize.sh).
$(addprefix sim-,$(PROOFS)): sim-%:
	@mkdir -p $(BUILD_DIR)/sim_$*
	@rm -f $(BUILD_DIR)/$@.log
	@cd $(ROOT) && if $(VERILATOR) $(VFLAGS) -DFV_TOP=cmb_$(or $(FV_$*),$*)_fv \
	  -DFV_EVENT_W=$(or $(EVENTS_$(or $(FV_$*),$*)),4) -Mdir $(BUILD_DIR)/sim_$* \
	  $(RTL_$*) formal/cmb_$(or $(FV_$*),$*)_fv.sv formal/cmb_fv_bench.sv -o sim \
	  > $(BUILD_DIR)/sim_$*.build.log 2>&1; then \
	    scripts/run_limited.sh $(SIM_LIMIT) $(BUILD_DIR)/$@.log $(BUILD_DIR)/sim_$*/sim +name=$@ \
	      +verilator+seed+1 $(ARGS_$*); \
	    verdict=$$(scripts/summarize.sh $(BUILD_DIR)/$@.log | head -n 1); log=$(BUILD_DIR)/$@.log; \
	  else verdict="$@: build failed"; log=$(BUILD_DIR)/sim_$*.build.log; fi; \
	  reason=$${verdict#$@: }; \
	  grep -qx "PASS $@" $$log || [ "$$reason" != "1 passed, 0 failed" ] || reason="no PASS line"; \
	  if [ "$$reason" = "1 passed, 0 failed" ]; then \
	    echo "PASS $@" > $(BUILD_DIR)/$@.result; \
	  else echo "FAIL $@ ($${reason#FAIL, }, $$log)" > $(BUILD_DIR)/$@.result; fi
