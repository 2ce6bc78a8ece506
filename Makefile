# Coesfeld-MBIST build and test entry points

BUILDS      ?= default lean max pnr
BUILD_DIR   ?= build
JOBS        ?= $(shell nproc)
JOBS        := $(JOBS)
TEST_JOBS   ?= $(JOBS)
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys
export TMPDIR := /tmp

# Compiler cache for the C++ of the models and harnesses, where ccache is
# installed. The mutant copies pass the main tree's cache and base folder, so a
# copy recompiles only the files that its one changed line reaches.
# The shell look-ups are expanded once, because every recipe and sub-make would
# run them again through the exported variable.
OBJCACHE             ?= $(shell command -v ccache 2>/dev/null)
OBJCACHE             := $(OBJCACHE)
export OBJCACHE
export CCACHE_DIR     ?= $(CURDIR)/build/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros

VFLAGS_LINT := --lint-only -Wall --top-module cmb_top

# The default build with one option left out, by parameter override of the
# same file list. A variant name maps to its parameter, no-repair to HAS_REPAIR.
VARIANTS    := no-repair no-diag no-rom no-apb no-transparent
variant_param = HAS_$(shell echo $(1) | sed 's/^no-//' | tr a-z A-Z)
SUITES      := unit-prim unit-tap unit-seq unit-ctrl unit-wrap unit-ra unit-chain unit-fuse unit-diag test-model test-top test-top-model test-lean \
	test-max test-max-big test-max-all test-campaign-model test-campaign test-trans-campaign-model test-trans-campaign \
	test-trans-abort test-trans-abort-groups test-trans-reset test-diag-model test-diag test-diag-garbage test-diag-replay-a \
	test-diag-replay-b test-diag-max test-diag-lean test-fuse-image test-fuse-load test-fuse-load-word test-fuse-program \
	test-fuse-cut test-fuse-cut-sweep test-repair-ra test-repair-ra-b test-repair-builtin test-repair-chain test-repair-retest \
	test-repair-reset test-rom test-rom-max test-audit-capture test-audit-repair test-audit-spec test-audit-ops test-meet test-pc-width test-fuse-timing test-access test-harden test-pnr \
	test-chain-fuse test-chain-reset test-chain-reset-max test-retest-abort \
	test-chain-serial test-chain-serial-max $(addprefix test-option-,$(VARIANTS)) \
	test-trans test-trans-max test-trans-pnr test-trans-lean $(addprefix test-trans-option-,$(VARIANTS))

.PHONY: all lint elab test model mutants $(addprefix lint-default-,$(VARIANTS)) $(addprefix elab-default-,$(VARIANTS)) mutant-tap mutant-seq mutant-regfile mutant-scheduler \
	mutant-fabric mutant-wrap mutant-ra mutant-repair mutant-chain mutant-fuse mutant-rom mutant-diag clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) \
	$(SUITES)

all: lint elab test

# LINT
lint: $(addprefix lint-,$(BUILDS)) $(addprefix lint-default-,$(VARIANTS)) lint-pnr-top
	@echo "lint: $(words $(BUILDS)) builds, $(words $(VARIANTS)) variants and the layout top clean"

$(addprefix lint-,$(BUILDS)): lint-%:
	@mkdir -p $(BUILD_DIR)/lint
	$(VERILATOR) $(VFLAGS_LINT) -f rtl/cmb_$*.f
	$(SLANG) -q --top cmb_top -f rtl/cmb_$*.f

# The layout top with the behavioral models of its fakeram macros
.PHONY: lint-pnr-top
lint-pnr-top:
	$(VERILATOR) --lint-only -Wall --top-module cmb_pnr_top -f dv/tb/pnr/cmb_pnr_tb.f
	$(SLANG) -q --top cmb_pnr_top -f dv/tb/pnr/cmb_pnr_tb.f

$(addprefix lint-default-,$(VARIANTS)): lint-default-%:
	$(VERILATOR) $(VFLAGS_LINT) -G$(call variant_param,$*)=0 -f rtl/cmb_default.f
	$(SLANG) -q --top cmb_top -G $(call variant_param,$*)=0 -f rtl/cmb_default.f

# ELABORATION
# Yosys reads the build, fails on latches, combinational loops and multiple
# drivers (check -assert), and on any net that the frontend tied to x because
# nothing drives it. Those ties are module-level connections, whereas the x
# defaults of full-case multiplexers sit on cell ports and are not matched.
elab: $(addprefix elab-,$(BUILDS)) $(addprefix elab-default-,$(VARIANTS))
	@echo "elab: $(words $(BUILDS)) builds and $(words $(VARIANTS)) variants clean"

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	$(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log -p "read_slang -D SYNTHESIS --top cmb_top -f rtl/cmb_$*.f; \
	  hierarchy -check -top cmb_top; proc; flatten; opt_clean; check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  write_rtlil $(BUILD_DIR)/elab/$*.il"
	@if grep -nE "^  connect .*[0-9]+'[01xz]*x" $(BUILD_DIR)/elab/$*.il; then \
	  echo "elab-$*: undriven nets above"; exit 1; fi

$(addprefix elab-default-,$(VARIANTS)): elab-default-%:
	@mkdir -p $(BUILD_DIR)/elab
	$(YOSYS) -q -l $(BUILD_DIR)/elab/default-$*.log -p "read_slang -D SYNTHESIS --top cmb_top \
	  -G $(call variant_param,$*)=0 -f rtl/cmb_default.f; \
	  hierarchy -check -top cmb_top; proc; flatten; opt_clean; check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  write_rtlil $(BUILD_DIR)/elab/default-$*.il"
	@if grep -nE "^  connect .*[0-9]+'[01xz]*x" $(BUILD_DIR)/elab/default-$*.il; then \
	  echo "elab-default-$*: undriven nets above"; exit 1; fi

# TESTS
# Every suite writes its output to $(BUILD_DIR)/test/<suite>.out, which ends
# with one count line and the exit status. The summary judges each output, adds
# them up and fails on every failure but the cases of dv/known_failures.txt.
TEST_DIR := $(abspath $(BUILD_DIR))/test

# Wall-clock limit of a suite run and of a unit testbench's make, in seconds
SUITE_LIMIT ?= 3600

# One make builds every harness binary once, as a prerequisite of its suites, and
# starts each suite as soon as its binary is ready. A suite whose binary fails
# to build leaves no output, which the summary counts as a failure. The longest
# runs and their models start first, so that none of them ends the stage alone.
LONG_SUITES := test-campaign test-trans-campaign test-fuse-load-word test-max-big test-fuse-load test-fuse-cut-sweep \
	test-chain-serial-max test-diag-max test-top-model unit-wrap
test:
	@mkdir -p $(TEST_DIR)
	@rm -rf $(TEST_DIR)/*.out $(TEST_DIR)/coverage
	-@$(MAKE) --no-print-directory -k -j $(TEST_JOBS) $(filter $(LONG_SUITES),$(SUITES)) \
	  $(filter-out $(LONG_SUITES),$(SUITES))
	@scripts/summarize.sh -k dv/known_failures.txt $(addprefix $(TEST_DIR)/,$(addsuffix .out,$(SUITES)))

UNIT_MAKE = $(MAKE) --no-print-directory -C dv/unit/$(1) test BUILD_DIR=$(abspath $(BUILD_DIR))/unit/$(1)

unit-prim unit-tap unit-seq unit-ctrl unit-wrap unit-ra unit-chain unit-fuse unit-diag: unit-%:
	@mkdir -p $(TEST_DIR)
	@rm -f $(TEST_DIR)/$@.out; scripts/run_limited.sh $(SUITE_LIMIT) $(TEST_DIR)/$@.out $(call UNIT_MAKE,$*); \
	  verdict=$$(scripts/summarize.sh $(TEST_DIR)/$@.out); status=$$?; echo "$$verdict" | head -n 1; exit $$status

# Top-level harness: one Verilator model library per file list and option set,
# shared by every test program of that build, and linked with the C++ harness,
# the memory models and the reference model.
VERILATOR_ROOT ?= $(shell $(VERILATOR) --getenv VERILATOR_ROOT)
VERILATOR_ROOT := $(VERILATOR_ROOT)
TB_CPP   := dv/tb/cmb_harness.cpp dv/model/cmb_mem_model.cpp dv/model/cmb_ref_model.cpp
TB_HDR   := $(wildcard dv/tb/*.h dv/model/*.h dv/tests/top/*.h dv/tests/campaign/*.h)
# The model's make joins the caller's job pool (no -j of its own). Every model
# file reads the model's precompiled header (about 90 MB for the max model),
# which takes about half a second per file, so the files are large. Functions
# are still split at 4,000 statements, which keeps the simulation code as it
# was with small files. The header differs on every build, so the compiler
# cache never reuses a model file, and a mutant copy compiles its whole model
# whatever the file size. Loops of up to 256 passes are unrolled, among them
# the 144-bit byte mask of every wrapper, which makes the 32-instance campaign
# model run a sixth faster.
TB_FLAGS := --cc --build -Wall -Wno-UNUSEDPARAM --assert -O2 --x-assign unique --x-initial unique \
	--no-timing --output-split 60000 --output-split-cfuncs 4000 --unroll-count 256 --top-module cmb_tb_top \
	--prefix Vcmb_tb_top -Idv/tb
TB_CFLAGS = -O2 -std=c++17 -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/model \
	-DCMB_TOP_TEST_DIR=\"$(CURDIR)/dv/tests/top\"
TB_LINK  := -pthread -latomic

# Coverage counters are built into the models of the default build and of the
# layout top for every run, so that make coverage reads the counts of the test
# suites instead of building and running them a second time. The cover points
# name the default harness hierarchy. A line counter inside a function makes
# its call in a $$past argument look like a side effect to Verilator, which only
# the coverage build reports.
COVERAGE_MODELS    ?= cmb_default cmb_pnr_tb
COVER_POINT_MODELS ?= cmb_default
coverage_sv    = $(if $(filter $(1),$(COVERAGE_MODELS)),dv/coverage/cmb_cov_dump.sv \
  $(if $(filter $(1),$(COVER_POINT_MODELS)),dv/coverage/cmb_cover.sv))
coverage_flags = $(if $(filter $(1),$(COVERAGE_MODELS)),--coverage-line --coverage-user -Wno-SIDEEFFECT \
  $(call coverage_sv,$(1)))
coverage_cpp   = $(if $(filter $(1),$(COVERAGE_MODELS)),dv/coverage/cmb_cov_dump.cpp)

RTL_SRC  := $(wildcard rtl/*.f rtl/*.sv rtl/*/*.sv rtl/cfg/*/*.sv)

# Model library name of a file list and its Verilator options. The options are
# stripped first, so that a call that breaks its line before them names the
# same library as one that does not.
space := $(subst ,, )
tb_model_name = $(subst $(space),_,$(subst =,_,$(subst -,_,$(subst .,_,$(subst /,_,$(subst +,_,$(strip \
  $(basename $(notdir $(1)))$(strip $(2)))))))))

# The default and campaign models carry the long runs and compile at -O2. The
# max model compiles at -O1, which runs its suites a quarter faster than -Og
# (test-max-big 144 instead of 201 CPU-s, run side by side). The others compile
# at -Og. The run-once code (Verilator's slow files) compiles at -O0 in every
# model, which builds the campaign model a ninth faster and the layout top, with
# its coverage points, in half the time. The Verilator library compiles at -O2
# in every model, because every evaluation calls its assertion controls, and the
# compiler cache then shares it between models. Built with make -j2 and the
# compiler cache off, the max model takes 209 CPU-s (235 with -Og and files of
# 4,000 statements) and the default model 145 CPU-s (175). The levels are set
# through OPT_* only, because -CFLAGS comes later on the command line and would
# override OPT_SLOW.
O2_MODELS := cmb_default cmb_campaign
O1_MODELS := cmb_max
model_opt    = $(if $(filter $(1),$(O2_MODELS)),-O2,$(if $(filter $(1),$(O1_MODELS)),-O1,-Og))
model_cflags = -MAKEFLAGS "OPT_FAST=$(call model_opt,$(1)) OPT_SLOW=-O0 OPT_GLOBAL=-O2"

# Testbench top of a model, where it is not dv/tb/cmb_tb_top.sv
tb_top = $(or $(TB_TOP_$(1)),dv/tb/cmb_tb_top.sv)

# A model's options are kept in a file that is rewritten only when they change,
# so that a change of options rebuilds the model
string_eq = $(and $(findstring $(1),$(2)),$(findstring $(2),$(1)))
write_if_changed = $(shell mkdir -p $(dir $(1)))$(if \
  $(call string_eq,$(strip $(2)),$(strip $(file <$(1)))),,$(file >$(1),$(strip $(2))))
model_options = $(TB_FLAGS) $(2) $(call model_cflags,$(1)) $(call coverage_flags,$(1))

# tb_model(name, file list, Verilator options), defined once per name, with the
# objects of the harness and test sources compiled against that model's headers.
# The two precompiled headers of a model take nine tenths of its folder and are
# read only while it compiles, so they are deleted once the library is built.
define tb_model
$(call write_if_changed,$(BUILD_DIR)/tb/model_$(1).options,$(call model_options,$(1),$(3)))
$(BUILD_DIR)/tb/model_$(1)/Vcmb_tb_top__ALL.a: $(RTL_SRC) $(call tb_top,$(1)) $(wildcard dv/tb/*.svh) $(filter $(BUILD_DIR)/%,$(2)) \
  $(BUILD_DIR)/tb/model_$(1).options $(call coverage_sv,$(1))
	@mkdir -p $(BUILD_DIR)/tb/model_$(1)
	+$(VERILATOR) $(call model_options,$(1),$(3)) -Mdir $(BUILD_DIR)/tb/model_$(1) -f $(2) $(call tb_top,$(1)) \
	  > $(BUILD_DIR)/tb/model_$(1).build.log 2>&1 \
	  || { tail -n 30 $(BUILD_DIR)/tb/model_$(1).build.log; echo "BUILD FAILED model_$(1)"; exit 1; }
	@rm -f $(BUILD_DIR)/tb/model_$(1)/*.gch

$(BUILD_DIR)/tb/model_$(1)/obj/%.o: %.cpp $(BUILD_DIR)/tb/model_$(1)/Vcmb_tb_top__ALL.a $(TB_HDR)
	@mkdir -p $$(@D)
	$(OBJCACHE) $(CXX) $(TB_CFLAGS) -I$(BUILD_DIR)/tb/model_$(1) -I$(VERILATOR_ROOT)/include \
	  -I$(VERILATOR_ROOT)/include/vltstd -c $$< -o $$@ > $$@.log 2>&1 \
	  || { tail -n 30 $$@.log; echo "BUILD FAILED $$@"; exit 1; }
endef

tb_objects = $(patsubst %.cpp,$(BUILD_DIR)/tb/model_$(1)/obj/%.o,$(TB_CPP) $(call coverage_cpp,$(1)) $(2))

# tb_rule(binary, file list, test sources[, Verilator options])
TB_BINARIES :=
define tb_rule
TB_BINARIES += $(BUILD_DIR)/tb/$(1)/$(1)
$(if $(TB_MODEL_$(call tb_model_name,$(2),$(4))),,\
  $(eval TB_MODEL_$(call tb_model_name,$(2),$(4)) := 1)\
  $(eval $(call tb_model,$(call tb_model_name,$(2),$(4)),$(2),$(4))))
$(BUILD_DIR)/tb/$(1)/$(1): $(call tb_objects,$(call tb_model_name,$(2),$(4)),$(3))
	@mkdir -p $(BUILD_DIR)/tb/$(1)
	$(CXX) $$(filter %.o,$$^) $(BUILD_DIR)/tb/model_$(call tb_model_name,$(2),$(4))/Vcmb_tb_top__ALL.a \
	  $(BUILD_DIR)/tb/model_$(call tb_model_name,$(2),$(4))/libverilated.a $(TB_LINK) -o $$@ \
	  > $(BUILD_DIR)/tb/$(1).build.log 2>&1 || { tail -n 30 $(BUILD_DIR)/tb/$(1).build.log; echo "BUILD FAILED $(1)"; exit 1; }
endef

$(eval $(call tb_rule,top_default,rtl/cmb_default.f,dv/tests/top/cmb_top_test.cpp))

# run_suite(suite, binary, arguments). The coverage counts of a run go to
# $(TEST_DIR)/coverage/<suite>, with the name of its binary written last.
define run_suite
	@mkdir -p $(TEST_DIR)
	@rm -rf $(TEST_DIR)/coverage/$(1) && mkdir -p $(TEST_DIR)/coverage/$(1)
	@if $(MAKE) --no-print-directory $(BUILD_DIR)/tb/$(2)/$(2) > $(TEST_DIR)/$(1).out 2>&1; then \
	    start=$$(date +%s); scripts/run_limited.sh $(SUITE_LIMIT) $(TEST_DIR)/$(1).out env -C $(BUILD_DIR)/tb \
	      CMB_COVERAGE_DIR=$(TEST_DIR)/coverage/$(1) ./$(2)/$(2) $(3); \
	    echo "$(BUILD_DIR)/tb/$(2)/$(2)" > $(TEST_DIR)/coverage/$(1)/binary; \
	  else echo "BUILD FAILED $(2)" >> $(TEST_DIR)/$(1).out; fi; \
	  verdict=$$(scripts/summarize.sh $(TEST_DIR)/$(1).out); status=$$?; \
	  echo "$$(echo "$$verdict" | head -n 1) ($$(( $$(date +%s) - $${start:-$$(date +%s)} )) s run)"; exit $$status
endef

test-top:
	$(call run_suite,test-top,top_default,)

$(eval $(call tb_rule,top_model,rtl/cmb_default.f,dv/tests/top/cmb_top_model_test.cpp))

test-top-model:
	$(call run_suite,test-top-model,top_model,)

$(eval $(call tb_rule,build_lean,rtl/cmb_lean.f,dv/tests/top/cmb_build_test.cpp))
$(eval $(call tb_rule,build_max,rtl/cmb_max.f,dv/tests/top/cmb_build_test.cpp))

test-lean:
	$(call run_suite,test-lean,build_lean,lean)

# The two long March runs of the max build are suites of their own, so they run
# beside the rest

test-max:
	$(call run_suite,test-max,build_max,max build_register unbuilt_registers tap_and_reset)

test-max-big:
	$(call run_suite,test-max-big,build_max,max max_big_instance)

test-max-all:
	$(call run_suite,test-max-all,build_max,max max_all_march)

# Fault campaign: the test configuration swaps the build's instance table for
# 32 small instances, so one run carries one fault in each of them. Options of
# the campaign model follow its file list, after the common ones. Its C++
# compiles as four groups instead of 166 files, because every compiler run
# spends about a second on the templates of the model header. From an empty
# build folder, make -j2 of both campaign programs took 245 CPU-s instead of
# 308 to 333, and the runs are as fast as before.
CAMPAIGN_VFLAGS := --output-groups 4
$(call write_if_changed,$(BUILD_DIR)/tb/cmb_campaign.options,$(CAMPAIGN_VFLAGS))
$(BUILD_DIR)/tb/cmb_campaign.f: rtl/cmb_default.f $(BUILD_DIR)/tb/cmb_campaign.options
	@mkdir -p $(@D)
	{ sed 's#rtl/cfg/default/cmb_cfg_pkg.sv#dv/cfg/campaign/cmb_cfg_pkg.sv#' $<; echo '$(CAMPAIGN_VFLAGS)'; } > $@

$(eval $(call tb_rule,campaign_rtl,$(BUILD_DIR)/tb/cmb_campaign.f,dv/tests/campaign/cmb_fault_list.cpp dv/tests/campaign/campaign_rtl.cpp))
$(BUILD_DIR)/tb/campaign_rtl/campaign_rtl: $(BUILD_DIR)/tb/cmb_campaign.f dv/cfg/campaign/cmb_cfg_pkg.sv

# Model programs in plain C++
CXX_TEST := g++ -std=c++17 -O2 -Wall -Wextra -Idv/model -Idv/tests/campaign
MODEL_CPP := dv/model/cmb_mem_model.cpp dv/model/cmb_ref_model.cpp

$(BUILD_DIR)/tb/test_model/test_model: $(MODEL_CPP) $(wildcard dv/model/*.h) dv/tests/model/test_model.cpp
	@mkdir -p $(@D)
	$(CXX_TEST) $(MODEL_CPP) dv/tests/model/test_model.cpp -o $@ || { echo "BUILD FAILED test_model"; exit 1; }

$(BUILD_DIR)/tb/campaign_model/campaign_model: $(MODEL_CPP) $(wildcard dv/model/*.h dv/tests/campaign/*)
	@mkdir -p $(@D)
	$(CXX_TEST) $(MODEL_CPP) dv/tests/campaign/cmb_fault_list.cpp dv/tests/campaign/campaign_model.cpp -o $@ \
	  || { echo "BUILD FAILED campaign_model"; exit 1; }

test-model:
	$(call run_suite,test-model,test_model,$(CURDIR))

test-campaign-model:
	$(call run_suite,test-campaign-model,campaign_model,$(CURDIR)/dv/cfg/campaign/cmb_cfg_pkg.sv)

# Each campaign program forks --jobs workers. Under make -j a worker past the
# first starts only once it holds a job slot of make, so the campaigns share
# the slots of the suites beside them instead of adding to them.
test-campaign:
	$(call run_suite,test-campaign,campaign_rtl,--jobs $(JOBS))

# Transparent March C- on the same faults, against March C- in the model
TRANS_CAMPAIGN_SRC := dv/tests/campaign/cmb_fault_list.cpp dv/tests/campaign/cmb_transparent.cpp
$(eval $(call tb_rule,campaign_trans_rtl,$(BUILD_DIR)/tb/cmb_campaign.f,$(TRANS_CAMPAIGN_SRC) \
  dv/tests/campaign/campaign_trans_rtl.cpp))
$(BUILD_DIR)/tb/campaign_trans_rtl/campaign_trans_rtl: $(BUILD_DIR)/tb/cmb_campaign.f dv/cfg/campaign/cmb_cfg_pkg.sv

$(BUILD_DIR)/tb/campaign_trans_model/campaign_trans_model: $(MODEL_CPP) $(wildcard dv/model/*.h dv/tests/campaign/*)
	@mkdir -p $(@D)
	$(CXX_TEST) $(MODEL_CPP) $(TRANS_CAMPAIGN_SRC) dv/tests/campaign/campaign_trans_model.cpp -o $@ \
	  || { echo "BUILD FAILED campaign_trans_model"; exit 1; }

test-trans-campaign-model:
	$(call run_suite,test-trans-campaign-model,campaign_trans_model,$(CURDIR)/dv/cfg/campaign/cmb_cfg_pkg.sv)

test-trans-campaign:
	$(call run_suite,test-trans-campaign,campaign_trans_rtl,--jobs $(JOBS))

# Fuse image model in plain C++, fuse controller at the top of the default build
$(BUILD_DIR)/tb/fuse_image/fuse_image: include/cmb_regs.h dv/model/cmb_mem_model.cpp dv/model/cmb_fuse_image.cpp \
  $(wildcard dv/model/*.h) dv/tests/model/test_fuse_image.cpp
	@mkdir -p $(@D)
	$(CXX_TEST) -Iinclude dv/model/cmb_mem_model.cpp dv/model/cmb_fuse_image.cpp dv/tests/model/test_fuse_image.cpp \
	  -o $@ || { echo "BUILD FAILED fuse_image"; exit 1; }

$(eval $(call tb_rule,fuse_top,rtl/cmb_default.f,dv/model/cmb_fuse_image.cpp dv/tests/top/cmb_fuse_test.cpp))

test-fuse-image:
	$(call run_suite,test-fuse-image,fuse_image,)

# The longest cases of the load and cut groups run as suites of their own,
# beside the rest of their group. Every case builds its own harness from a
# fixed seed, so a case runs the same alone. program_cut_recoverable checks
# the results of both cut sweeps, so it runs after them in their suite. A minus
# name takes a case out.
test-fuse-load:
	$(call run_suite,test-fuse-load,fuse_top,load -multi_flips_word)

test-fuse-load-word:
	$(call run_suite,test-fuse-load-word,fuse_top,multi_flips_word)

test-fuse-program:
	$(call run_suite,test-fuse-program,fuse_top,program)

FUSE_CUT_SWEEP := program_cut_power program_cut_core_reset program_cut_recoverable

test-fuse-cut:
	$(call run_suite,test-fuse-cut,fuse_top,cut $(addprefix -,$(FUSE_CUT_SWEEP)))

test-fuse-cut-sweep:
	$(call run_suite,test-fuse-cut-sweep,fuse_top,$(FUSE_CUT_SWEEP))

# Fail capture: one harness binary per build serves the directed cases and the
# replay maps. Suites that share a binary name it as a prerequisite, so that a
# parallel make builds it once.
$(eval $(call tb_rule,diag_default,rtl/cmb_default.f,dv/tests/top/cmb_diag_test.cpp))
$(eval $(call tb_rule,diag_max,rtl/cmb_max.f,dv/tests/top/cmb_diag_test.cpp))
$(eval $(call tb_rule,diag_lean,rtl/cmb_lean.f,dv/tests/top/cmb_diag_test.cpp))

DIAG_CASES := t1_no_hold t2_garbage_stop_one t3_log_one_short dr4_three_instances t4_stop_sixteen \
	t5_resume_draining t6_last_read t7_abort_stopped t8_instance_order t9_reset_stopped abort_in_flight \
	tap_reset_stopped resume_not_stopped access_after_resets dr3_alternate_slots targets_with_fails \
	stop_alignment port_alignment count_mode_no_wait
DIAG_GARBAGE_CASES := garbage_stop garbage_saturation openocd_log_record
DIAG_MAX_CASES := t3_max_instances_2_9 t4_stop_sixteen t6_last_read dr3_alternate_slots replay_max

$(BUILD_DIR)/tb/test_fail_log/test_fail_log: $(MODEL_CPP) $(wildcard dv/model/*.h) dv/tests/model/test_fail_log.cpp
	@mkdir -p $(@D)
	$(CXX_TEST) $(MODEL_CPP) dv/tests/model/test_fail_log.cpp -o $@ || { echo "BUILD FAILED test_fail_log"; exit 1; }

test-diag-model:
	$(call run_suite,test-diag-model,test_fail_log,$(CURDIR)/rtl/cfg/default/cmb_cfg_pkg.sv)

test-diag:
	$(call run_suite,test-diag,diag_default,$(DIAG_CASES))

test-diag-garbage:
	$(call run_suite,test-diag-garbage,diag_default,$(DIAG_GARBAGE_CASES))

test-diag-replay-a:
	$(call run_suite,test-diag-replay-a,diag_default,replay_a)

test-diag-replay-b:
	$(call run_suite,test-diag-replay-b,diag_default,replay_b)

test-diag-max:
	$(call run_suite,test-diag-max,diag_max,$(DIAG_MAX_CASES))

test-diag-lean:
	$(call run_suite,test-diag-lean,diag_lean,lean_absent)

# Redundancy analysis, repair chain and retest at the top of the default build,
# against the reference model and the analysis model. The suites share one binary.
$(eval $(call tb_rule,repair_default,rtl/cmb_default.f,dv/model/cmb_ra_model.cpp dv/tests/top/cmb_repair_test.cpp))

# The two map sets of the analysis run as suites of their own
test-repair-ra:
	$(call run_suite,test-repair-ra,repair_default,ra -ra_maps_b)

test-repair-ra-b:
	$(call run_suite,test-repair-ra-b,repair_default,ra_maps_b)

test-repair-builtin:
	$(call run_suite,test-repair-builtin,repair_default,builtin)

test-repair-chain:
	$(call run_suite,test-repair-chain,repair_default,chain)

test-repair-retest:
	$(call run_suite,test-repair-retest,repair_default,retest)

test-repair-reset:
	$(call run_suite,test-repair-reset,repair_default,reset)

# Serial repair chain at the top of the default and max builds, against the
# chain model
CHAIN_SRC := dv/model/cmb_chain_model.cpp dv/model/cmb_fuse_image.cpp dv/model/cmb_ra_model.cpp \
	dv/tests/top/cmb_chain_test.cpp
$(eval $(call tb_rule,chain_default,rtl/cmb_default.f,$(CHAIN_SRC)))
$(eval $(call tb_rule,chain_max,rtl/cmb_max.f,$(CHAIN_SRC)))

test-chain-serial:
	$(call run_suite,test-chain-serial,chain_default,)

test-chain-serial-max:
	$(call run_suite,test-chain-serial-max,chain_max,max)

# ROM test at the top of the default and max builds
$(eval $(call tb_rule,rom_default,rtl/cmb_default.f,dv/tests/top/cmb_rom_test.cpp))
$(eval $(call tb_rule,rom_max,rtl/cmb_max.f,dv/tests/top/cmb_rom_test.cpp))

test-rom:
	$(call run_suite,test-rom,rom_default,)

test-rom-max:
	$(call run_suite,test-rom-max,rom_max,)

# Audit probes of the specification at the top of the default build
$(eval $(call tb_rule,audit_capture,rtl/cmb_default.f,dv/model/cmb_ra_model.cpp dv/tests/top/cmb_audit_capture_test.cpp))
$(eval $(call tb_rule,audit_repair,rtl/cmb_default.f,dv/model/cmb_fuse_image.cpp dv/model/cmb_ra_model.cpp dv/tests/top/cmb_audit_repair_test.cpp))

test-audit-capture:
	$(call run_suite,test-audit-capture,audit_capture,)

test-audit-repair:
	$(call run_suite,test-audit-repair,audit_repair,)

$(eval $(call tb_rule,audit_spec,rtl/cmb_default.f,dv/model/cmb_fuse_image.cpp dv/tests/top/cmb_audit_spec_test.cpp))

test-audit-spec:
	$(call run_suite,test-audit-spec,audit_spec,)

# Second audit of the specification: APB strobes, REPLACE against host writes,
# reset values, test mode over groups and endings, the register map and loop tags
$(eval $(call tb_rule,audit_ops,rtl/cmb_default.f,dv/model/cmb_chain_model.cpp dv/model/cmb_fuse_image.cpp dv/model/cmb_ra_model.cpp dv/tests/top/cmb_audit_ops_test.cpp))

test-audit-ops:
	$(call run_suite,test-audit-ops,audit_ops,)

# Requests that meet on one register or resource, swept cycle by cycle
$(eval $(call tb_rule,meet_default,rtl/cmb_default.f,dv/model/cmb_ra_model.cpp dv/tests/top/cmb_meet_test.cpp))

test-meet:
	$(call run_suite,test-meet,meet_default,)

# Live PC with its loop depth, PC after range errors, and data bits above each
# instance's width
$(eval $(call tb_rule,pc_width,rtl/cmb_default.f,dv/model/cmb_ra_model.cpp dv/tests/top/cmb_pc_width_test.cpp))

test-pc-width:
	$(call run_suite,test-pc-width,pc_width,)

# FUSE_SENSE and FUSE_PULSE written while a strobe or pulse runs
$(eval $(call tb_rule,fuse_timing,rtl/cmb_default.f,dv/model/cmb_fuse_image.cpp dv/model/cmb_ra_model.cpp dv/tests/top/cmb_fuse_timing_test.cpp))

test-fuse-timing:
	$(call run_suite,test-fuse-timing,fuse_timing,)

# ABORT swept over both passes of transparent runs from both hosts, ABORT held
# over a pause (TR-3), and the content-lost bit against core resets
$(eval $(call tb_rule,trans_abort,rtl/cmb_default.f,dv/tests/campaign/cmb_transparent.cpp \
  dv/tests/top/cmb_trans_abort_test.cpp))

# The sweeps over two groups run beside the rest of the ABORT cases
test-trans-abort:
	$(call run_suite,test-trans-abort,trans_abort,abort -abort_two_groups_apb -abort_two_groups_tap)

test-trans-abort-groups:
	$(call run_suite,test-trans-abort-groups,trans_abort,abort_two_groups_apb abort_two_groups_tap)

test-trans-reset:
	$(call run_suite,test-trans-reset,trans_abort,reset)

# APB and TAP access at the top: wait states, refusals, transfers and commands
# met by a reset, and register values after pulses of the core resets
$(eval $(call tb_rule,access,rtl/cmb_default.f,dv/tests/top/cmb_access_test.cpp))

test-access:
	$(call run_suite,test-access,access,)

# Release hardening at the top: garbage memory timing, FAIL_COUNT reads beside
# pops, commands from both hosts in consecutive accesses, ABORT right after START,
# and TCK held still through resets
$(eval $(call tb_rule,harden,rtl/cmb_default.f,dv/model/cmb_chain_model.cpp dv/model/cmb_fuse_image.cpp dv/tests/top/cmb_harden_test.cpp))

test-harden:
	$(call run_suite,test-harden,harden,)

# Fuse images streamed through the serial chain, resets in mid-operation and
# ABORT in the retest hand-over, on the default build and the reset cases on max
CHAIN_FUSE_SRC := dv/model/cmb_fuse_image.cpp dv/model/cmb_ra_model.cpp dv/tests/top/cmb_chain_fuse_test.cpp
$(eval $(call tb_rule,chain_fuse,rtl/cmb_default.f,$(CHAIN_FUSE_SRC)))
$(eval $(call tb_rule,chain_fuse_max,rtl/cmb_max.f,$(CHAIN_FUSE_SRC)))

test-chain-fuse:
	$(call run_suite,test-chain-fuse,chain_fuse,fuse)

test-chain-reset:
	$(call run_suite,test-chain-reset,chain_fuse,reset)

test-chain-reset-max:
	$(call run_suite,test-chain-reset-max,chain_fuse_max,reset_max)

test-retest-abort:
	$(call run_suite,test-retest-abort,chain_fuse,abort)

# Layout top of the pnr build with behavioral models of its fakeram macros. The
# harness binds to the top name cmb_tb_top, so the build has a top of its own.
PNR_TB_SRC := $(wildcard dv/tb/pnr/*.sv dv/tb/pnr/*.svh dv/tb/pnr/*.f)
TB_TOP_cmb_pnr_tb := dv/tb/pnr/cmb_tb_top.sv
$(eval $(call tb_rule,pnr_top,dv/tb/pnr/cmb_pnr_tb.f,dv/tests/top/cmb_pnr_test.cpp))
$(BUILD_DIR)/tb/model_cmb_pnr_tb/Vcmb_tb_top__ALL.a: $(PNR_TB_SRC)

test-pnr:
	$(call run_suite,test-pnr,pnr_top,)

# Default build with one option left out, one binary per variant with the
# option's parameter overridden at the testbench top
$(foreach variant,$(VARIANTS),$(eval $(call tb_rule,option_$(variant),rtl/cmb_default.f,\
  dv/tests/top/cmb_option_test.cpp,-G$(call variant_param,$(variant))=0)))

$(addprefix test-option-,$(VARIANTS)): test-option-%:
	$(call run_suite,test-option-$*,option_$*,)

# Transparent runs at the top of every build and variant with the option, and
# the option's absence on the lean build. One binary per model library.
TRANS_SRC := dv/tests/top/cmb_trans_test.cpp
TRANS_BUILDS := default max pnr lean
trans_list = $(if $(filter pnr,$(1)),dv/tb/pnr/cmb_pnr_tb.f,rtl/cmb_$(1).f)
$(foreach b,$(TRANS_BUILDS),$(eval $(call tb_rule,trans_$(b),$(call trans_list,$(b)),$(TRANS_SRC))))
$(foreach variant,$(VARIANTS),$(eval $(call tb_rule,trans_$(variant),rtl/cmb_default.f,$(TRANS_SRC),\
  -G$(call variant_param,$(variant))=0)))

test-trans:
	$(call run_suite,test-trans,trans_default,--build default default)

$(addprefix test-trans-,max pnr lean): test-trans-%:
	$(call run_suite,test-trans-$*,trans_$*,--build $*)

$(addprefix test-trans-option-,$(VARIANTS)): test-trans-option-%:
	$(call run_suite,test-trans-option-$*,trans_$*,--build $*)

# Binary of each suite
SUITE_BINARIES := test-top:top_default test-top-model:top_model test-lean:build_lean \
	test-max:build_max test-max-big:build_max test-max-all:build_max test-model:test_model \
	test-campaign-model:campaign_model test-campaign:campaign_rtl test-trans-campaign-model:campaign_trans_model \
	test-trans-campaign:campaign_trans_rtl test-fuse-image:fuse_image \
	test-fuse-load:fuse_top test-fuse-load-word:fuse_top test-fuse-program:fuse_top test-fuse-cut:fuse_top \
	test-fuse-cut-sweep:fuse_top \
	test-diag-model:test_fail_log test-diag:diag_default test-diag-garbage:diag_default \
	test-diag-replay-a:diag_default test-diag-replay-b:diag_default test-diag-max:diag_max \
	test-diag-lean:diag_lean test-repair-ra:repair_default test-repair-ra-b:repair_default test-repair-builtin:repair_default \
	test-repair-chain:repair_default test-repair-retest:repair_default \
	test-repair-reset:repair_default test-rom:rom_default test-rom-max:rom_max \
	test-audit-capture:audit_capture test-audit-repair:audit_repair test-audit-spec:audit_spec test-audit-ops:audit_ops test-meet:meet_default test-pc-width:pc_width \
	test-fuse-timing:fuse_timing test-access:access test-harden:harden test-pnr:pnr_top \
	test-trans-abort:trans_abort test-trans-abort-groups:trans_abort test-trans-reset:trans_abort test-chain-fuse:chain_fuse test-chain-reset:chain_fuse test-chain-reset-max:chain_fuse_max \
	test-retest-abort:chain_fuse \
	test-chain-serial:chain_default test-chain-serial-max:chain_max \
	$(foreach variant,$(VARIANTS),test-option-$(variant):option_$(variant)) \
	test-trans:trans_default test-trans-max:trans_max test-trans-pnr:trans_pnr test-trans-lean:trans_lean \
	$(foreach variant,$(VARIANTS),test-trans-option-$(variant):trans_$(variant))
suite_binary = $(BUILD_DIR)/tb/$(word 2,$(subst :, ,$(1)))/$(word 2,$(subst :, ,$(1)))
$(foreach pair,$(SUITE_BINARIES),$(eval $(word 1,$(subst :, ,$(pair))): $(call suite_binary,$(pair))))

# MUTANTS
# Deliberate test bugs from dv/mutants/mutants.tsv, each applied to a copy of the
# tree by scripts/mutants.py and run against the smallest suite that covers its
# unit. A row's test may name the cases that kill the mutant after a colon
# (mutant-wrap:default_0), and they reach the target below as CASES. The table
# is written by `scripts/mutants.py draw` before any run.
MUTANT_JOBS ?= $(shell n=$$(( $(JOBS) / 2 )); echo $$(( n > 0 ? n : 1 )))
mutants:
	@python3 scripts/mutants.py run --jobs $(MUTANT_JOBS) --build-dir $(BUILD_DIR)

.PHONY: mutant-prim
mutant-prim:
	@$(call UNIT_MAKE,prim)
mutant-tap:
	@$(call UNIT_MAKE,tap) $(if $(CASES),PHASES="$(CASES)")
mutant-seq:
	@$(call UNIT_MAKE,seq) BUILDS=default
mutant-regfile:
	@$(call UNIT_MAKE,ctrl) ONLY="$(addprefix tb_ctrl_regfile_,$(or $(CASES),default))"
mutant-scheduler:
	@$(call UNIT_MAKE,ctrl) ONLY=tb_ctrl_scheduler_default
mutant-fabric:
	@$(call UNIT_MAKE,ctrl) ONLY="tb_ctrl_fabric_default tb_ctrl_fabric_max"
mutant-wrap:
	@$(call UNIT_MAKE,wrap) $(if $(CASES),DEFAULT_IDX="$(patsubst default_%,%,$(filter default_%,$(CASES)))" \
	  MAX_IDX="$(patsubst max_%,%,$(filter max_%,$(CASES)))" \
	  LEAN_IDX="$(patsubst lean_%,%,$(filter lean_%,$(CASES)))",DEFAULT_IDX="0 4 5 6" MAX_IDX="10")
mutant-ra:
	@$(call UNIT_MAKE,ra) $(if $(filter directed,$(CASES)),LOGS="warnings ra" MAPS=0)
mutant-repair:
	@$(MAKE) --no-print-directory test-repair-chain test-repair-retest
	@cat $(TEST_DIR)/test-repair-chain.out $(TEST_DIR)/test-repair-retest.out | grep -E "^[0-9]+ passed"
mutant-chain:
	@$(call UNIT_MAKE,chain) $(if $(CASES),ONLY="$(CASES)")
mutant-diag:
	$(call run_suite,mutant-diag,diag_default,$(or $(CASES),$(DIAG_CASES)))
mutant-rom:
	$(call run_suite,mutant-rom,rom_default,$(CASES))
mutant-fuse:
ifneq ($(strip $(CASES)),)
	$(call run_suite,mutant-fuse,fuse_top,$(CASES))
else
	@$(MAKE) --no-print-directory test-fuse-load test-fuse-load-word test-fuse-program
	@cat $(TEST_DIR)/test-fuse-load.out $(TEST_DIR)/test-fuse-load-word.out $(TEST_DIR)/test-fuse-program.out \
	  | grep -E "^[0-9]+ passed"
endif

clean:
	rm -rf $(BUILD_DIR)

# HOLD PROTOCOL MODEL (outside CI, Debian package rumur)
model:
	@command -v rumur >/dev/null || { echo "rumur missing: apt-get install rumur"; exit 1; }
	@mkdir -p $(BUILD_DIR)/model
	rumur --output $(BUILD_DIR)/model/cmb_hold.c model/cmb_hold.m
	cc -O2 -mcx16 -o $(BUILD_DIR)/model/cmb_hold $(BUILD_DIR)/model/cmb_hold.c -lpthread
	$(BUILD_DIR)/model/cmb_hold

# SYNTHESIS AND TIMING (outside CI, OpenROAD flow in $(FLOW_HOME))
SYN_BUILDS ?= default max
SYN_CORES  := $(shell n=$$(nproc); echo $$(( n < 4 ? n : 4 )))
ORFS = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
       WORK_HOME=$(CURDIR)/$(BUILD_DIR)/syn NUM_CORES=$(SYN_CORES) $(SYN_UNIT)

.PHONY: synth $(addprefix synth-,$(SYN_BUILDS))
synth: $(addprefix synth-,$(SYN_BUILDS))

$(addprefix synth-,$(SYN_BUILDS)): synth-%:
	$(ORFS) BUILD=$* synth
	$(ORFS) BUILD=$* run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=timing

# LAYOUT OF THE PNR BUILD (outside CI)
# The layout top with its eight fakeram macros is beyond what routes in this
# machine's memory, so it is synthesized and timed whole (`make synth-pnr`) and
# laid out unit by unit from the same config and SDC (`make pnr`). A wrapper
# unit is named with its instance, one per macro shape. The flow runs as a make
# of its own, because the outer make's flags (-k in particular) break its chain
# of copy rules.
PNR_DIR    ?= $(BUILD_DIR)/pnr-run
PNR_CORES  ?= $(shell n=$$(nproc); echo $$(( n < 4 ? n : 4 )))
PNR_UNITS  ?= cmb_reset cmb_sequencer cmb_scheduler cmb_collector cmb_regfile cmb_tap_access cmb_apb_slave \
	cmb_fabric cmb_fuse_ctrl cmb_repair_ctrl cmb_chain_ctrl cmb_chain_tree cmb_wrapper_0 cmb_wrapper_3 \
	cmb_wrapper_5 cmb_wrapper_7
PNR_FLOW    = env MAKEFLAGS= make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(abspath $(PNR_DIR)) NUM_CORES=$(PNR_CORES) BUILD=pnr
unit_args   = $(if $(filter cmb_wrapper_%,$(1)),UNIT=cmb_wrapper INST=$(patsubst cmb_wrapper_%,%,$(1)),UNIT=$(1))

.PHONY: synth-pnr pnr $(addprefix pnr-,$(PNR_UNITS))
synth-pnr:
	$(PNR_FLOW) UNIT=cmb_pnr_top synth
	$(PNR_FLOW) UNIT=cmb_pnr_top run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=timing

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	$(PNR_FLOW) $(call unit_args,$*) finish

pnr: $(addprefix pnr-,$(PNR_UNITS))
	python3 scripts/pnr_report.py $(PNR_DIR) $(PNR_UNITS)

# GATE LEVEL OF THE PNR BUILD (outside CI, after `make synth-pnr`)
# Icarus runs the netlist of the layout top from X with the flow's ASAP7 cell
# models and the fakeram models of dv/tb/pnr. `make xcheck` runs March C- on
# one macro twice, once with TCK running from power-up and once with TCK held
# still and i_trst_n low until the core resets are over (+tck_still). `make
# gate` runs all eight macros. All fail on any control output that is unknown
# after reset. GATE_NETLIST can name another netlist of
# the layout top, and GATE_PLUSARGS can add a stuck-at fault, such as
# "+fakeram_stuck=g_mem[4] +stuck_addr=63 +stuck_bit=20 +stuck_value=1
# +expect_fail=10".
GATE_NETLIST ?= $(PNR_DIR)/results/asap7/cmb_pnr/cmb_pnr_top/1_2_yosys.v
GATE_DIR     := $(BUILD_DIR)/gate
CELL_DIR      = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS    = $(sort $(wildcard $(CELL_DIR)/*RVT*.v)) $(CELL_DIR)/empty.v
GATE_MODELS  := dv/tb/pnr/cmb_fakeram.sv $(filter-out %/cmb_fakeram.sv %/cmb_tb_top.sv,$(wildcard dv/tb/pnr/*.sv))
GATE_PLUSARGS ?=
IVERILOG     ?= iverilog
VVP          ?= vvp

.PHONY: gate xcheck xcheck-tck-running xcheck-tck-still xcheck-rtl xcheck-rtl-tck-running \
	xcheck-rtl-tck-still gate-verilator gate-inputs
gate-inputs:
	@test -n "$(FLOW_HOME)" && test -f $(CELL_DIR)/empty.v || { echo "gate: ASAP7 cell models not found under FLOW_HOME"; exit 1; }
	@test -f $(GATE_NETLIST) || { echo "gate: netlist $(GATE_NETLIST) missing, run make synth-pnr"; exit 1; }

# The netlist can change under the same name, so the bench is always compiled again
$(GATE_DIR)/cmb_gate.vvp: gate-inputs
	@mkdir -p $(GATE_DIR)
	$(IVERILOG) -g2012 -Idv/tb/pnr -o $@ -s cmb_gate_tb $(GATE_MODELS) dv/gate/cmb_gate_tb.sv $(GATE_CELLS) \
	  $(GATE_NETLIST) > $(GATE_DIR)/cmb_gate.build.log 2>&1 \
	  || { tail -n 30 $(GATE_DIR)/cmb_gate.build.log; echo "BUILD FAILED cmb_gate"; rm -f $@; exit 1; }

# gate_run(name, simulator command): passes only with a count line and no failed line
define gate_run
	@mkdir -p $(TEST_DIR)
	@start=$$(date +%s); $(2) > $(TEST_DIR)/$(1).out 2>&1; status=$$?; \
	  grep -qE '^[0-9]+ passed, 0 failed$$' $(TEST_DIR)/$(1).out || status=1; \
	  grep -E '^(FAIL|output|o_|fakeram)' $(TEST_DIR)/$(1).out; \
	  echo "$(1): $$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(TEST_DIR)/$(1).out || echo 'no count line')" \
	    "($$(( $$(date +%s) - start )) s run)"; exit $$status
endef

xcheck: xcheck-tck-running xcheck-tck-still

xcheck-tck-running: $(GATE_DIR)/cmb_gate.vvp
	$(call gate_run,xcheck,$(VVP) -n $< +march_sel=08)

xcheck-tck-still: $(GATE_DIR)/cmb_gate.vvp
	$(call gate_run,xcheck-tck-still,$(VVP) -n $< +march_sel=08 +tck_still)

# The same two runs on the RTL, which Icarus cannot read directly. Yosys
# elaborates the layout top without synthesis (processes to flops, flattened,
# fakeram macros left as boxes), so the bench finds the macro pins under their
# netlist names. It needs no flow and takes about a minute.
GATE_RTL_DIR := $(BUILD_DIR)/gate-rtl
GATE_MACROS  := $(filter-out %/cmb_fakeram.sv %/cmb_tb_top.sv,$(wildcard dv/tb/pnr/*.sv))

$(GATE_RTL_DIR)/cmb_gate.vvp: $(RTL_SRC) $(GATE_MODELS) $(wildcard dv/tb/pnr/*.svh) dv/gate/cmb_gate_tb.sv
	@mkdir -p $(GATE_RTL_DIR)
	$(YOSYS) -q -l $(GATE_RTL_DIR)/elab.log -p "read_verilog -sv -lib -Idv/tb/pnr $(GATE_MACROS); \
	  read_slang -D SYNTHESIS --top cmb_pnr_top -f rtl/cmb_pnr.f; hierarchy -top cmb_pnr_top; \
	  proc; flatten; opt_clean; write_verilog -noattr $(GATE_RTL_DIR)/cmb_pnr_elab.v" \
	  || { echo "BUILD FAILED cmb_pnr_elab"; exit 1; }
	$(IVERILOG) -g2012 -Idv/tb/pnr -o $@ -s cmb_gate_tb $(GATE_MODELS) dv/gate/cmb_gate_tb.sv \
	  $(GATE_RTL_DIR)/cmb_pnr_elab.v > $(GATE_RTL_DIR)/cmb_gate.build.log 2>&1 \
	  || { tail -n 30 $(GATE_RTL_DIR)/cmb_gate.build.log; echo "BUILD FAILED cmb_gate (RTL)"; rm -f $@; exit 1; }

xcheck-rtl: xcheck-rtl-tck-running xcheck-rtl-tck-still

xcheck-rtl-tck-running: $(GATE_RTL_DIR)/cmb_gate.vvp
	$(call gate_run,xcheck-rtl,$(VVP) -n $< +march_sel=08)

xcheck-rtl-tck-still: $(GATE_RTL_DIR)/cmb_gate.vvp
	$(call gate_run,xcheck-rtl-tck-still,$(VVP) -n $< +march_sel=08 +tck_still)

gate: $(GATE_DIR)/cmb_gate.vvp
	$(call gate_run,gate,$(VVP) -n $< +march_sel=ff $(GATE_PLUSARGS))

# Verilator runs the same bench with the flop models of dv/gate in place of the
# flow's sequential cells, whose table primitives race in its schedule. A
# netlist with any other sequential cell fails to build. Nets start from random
# values of GATEV_SEED, and the bench's unknown-output checks pass trivially.
# The specify blocks of the cells hold only zero delays and timing checks.
GATEV_DIR    := $(BUILD_DIR)/gatev
GATEV_CELLS   = $(filter-out %_SEQ_RVT_TT_220101.v,$(GATE_CELLS)) $(wildcard dv/gate/*_ASAP7_75t_R.sv)
GATEV_SEED   ?= 1
GATEV_FLAGS  := --binary --timing --timescale 1ps/1ps -Wno-SPECIFYIGN --x-assign unique \
	--x-initial unique --top-module cmb_gate_tb --prefix Vcmb_gate_tb -Idv/tb/pnr

# The model build is long, so it is rebuilt only when an input, an option or
# the name of the netlist changes
$(if $(filter gate-verilator %/Vcmb_gate_tb,$(MAKECMDGOALS)),$(call \
  write_if_changed,$(GATEV_DIR)/options,$(GATEV_FLAGS) $(GATEV_CELLS) $(GATE_NETLIST)))
$(GATEV_DIR)/Vcmb_gate_tb: $(wildcard $(GATE_NETLIST)) $(GATE_MODELS) $(wildcard dv/tb/pnr/*.svh) dv/gate/cmb_gate_tb.sv \
  $(GATEV_CELLS) $(GATEV_DIR)/options | gate-inputs
	@mkdir -p $(GATEV_DIR)
	$(VERILATOR) $(GATEV_FLAGS) --build-jobs $(JOBS) -Mdir $(GATEV_DIR) $(GATE_MODELS) dv/gate/cmb_gate_tb.sv \
	  $(GATEV_CELLS) $(GATE_NETLIST) > $(GATEV_DIR)/cmb_gate.build.log 2>&1 \
	  || { tail -n 30 $(GATEV_DIR)/cmb_gate.build.log; echo "BUILD FAILED cmb_gate (Verilator)"; rm -f $@; exit 1; }

gate-verilator: $(GATEV_DIR)/Vcmb_gate_tb
	$(call gate_run,gate-verilator,$< +verilator+rand+reset+2 +verilator+seed+$(GATEV_SEED) +march_sel=ff $(GATE_PLUSARGS))

# FORMAL AND COVERAGE
.PHONY: formal coverage
formal:
	@$(MAKE) --no-print-directory -C formal -j 2 all BUILD_DIR=$(abspath $(BUILD_DIR))/formal

coverage:
	@scripts/coverage.sh $(BUILD_DIR) $(JOBS)

.PHONY: tb-binaries
tb-binaries: $(TB_BINARIES)
