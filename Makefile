# Coesfeld-MBIST build and test entry points

BUILDS      ?= default lean max pnr
BUILD_DIR   ?= build
JOBS        ?= $(shell nproc)
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys
export TMPDIR := /tmp

VFLAGS_LINT := --lint-only -Wall --top-module cmb_top
SUITES      := unit-tap unit-seq unit-ctrl unit-wrap test-model test-top test-campaign

.PHONY: all lint elab test model mutants clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) \
	$(SUITES)

all: lint elab test

# LINT
lint: $(addprefix lint-,$(BUILDS))
	@echo "lint: $(words $(BUILDS)) builds clean"

$(addprefix lint-,$(BUILDS)): lint-%:
	@mkdir -p $(BUILD_DIR)/lint
	$(VERILATOR) $(VFLAGS_LINT) -f rtl/cmb_$*.f
	$(SLANG) -q --top cmb_top -f rtl/cmb_$*.f

# ELABORATION
# Yosys reads the build, fails on latches, combinational loops and multiple
# drivers (check -assert), and on any net that the frontend tied to x because
# nothing drives it. Those ties are module-level connections, whereas the x
# defaults of full-case multiplexers sit on cell ports and are not matched.
elab: $(addprefix elab-,$(BUILDS))
	@echo "elab: $(words $(BUILDS)) builds clean"

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	$(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log -p "read_slang -D SYNTHESIS --top cmb_top -f rtl/cmb_$*.f; \
	  hierarchy -check -top cmb_top; proc; flatten; opt_clean; check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  write_rtlil $(BUILD_DIR)/elab/$*.il"
	@if grep -nE "^  connect .*[0-9]+'[01xz]*x" $(BUILD_DIR)/elab/$*.il; then \
	  echo "elab-$*: undriven nets above"; exit 1; fi

# TESTS
# Every suite writes its output to $(BUILD_DIR)/test/<suite>.out and ends it
# with one count line. The summary adds them up and fails only on cases that
# are not in dv/known_failures.txt.
TEST_DIR := $(abspath $(BUILD_DIR))/test

test:
	@mkdir -p $(TEST_DIR)
	@rm -f $(TEST_DIR)/*.out
	-@$(MAKE) --no-print-directory -k $(SUITES)
	@scripts/summarize.sh $(addprefix $(TEST_DIR)/,$(addsuffix .out,$(SUITES)))

UNIT_MAKE = $(MAKE) --no-print-directory -C dv/unit/$(1) test BUILD_DIR=$(abspath $(BUILD_DIR))/unit/$(1)

unit-tap unit-seq unit-ctrl unit-wrap: unit-%:
	@mkdir -p $(TEST_DIR)
	@$(call UNIT_MAKE,$*) > $(TEST_DIR)/$@.out 2>&1; status=$$?; \
	  grep -qE '^[0-9]+ passed, [0-9]+ failed$$' $(TEST_DIR)/$@.out || echo "0 passed, 1 failed" >> $(TEST_DIR)/$@.out; \
	  echo "$@: $$(tail -n 1 $(TEST_DIR)/$@.out)"; exit $$status

clean:
	rm -rf $(BUILD_DIR)

# HOLD PROTOCOL MODEL (outside CI, Debian package rumur)
model:
	@command -v rumur >/dev/null || { echo "rumur missing: apt-get install rumur"; exit 1; }
	@mkdir -p $(BUILD_DIR)/model
	rumur --output $(BUILD_DIR)/model/cmb_hold.c model/cmb_hold.m
	cc -O2 -mcx16 -o $(BUILD_DIR)/model/cmb_hold $(BUILD_DIR)/model/cmb_hold.c -lpthread
	$(BUILD_DIR)/model/cmb_hold
