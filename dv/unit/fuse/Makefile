ROOT      ?= $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/dv-fuse
VERILATOR ?= verilator
JOBS      ?= 1
IMAGES    ?= 60
BUILDS    ?= default max pnr

# Package, build table and fuse controller
rtl = $(ROOT)/rtl/pkg/cmb_pkg.sv \
      $(ROOT)/rtl/cfg/$(1)/cmb_cfg_pkg.sv \
      $(addprefix $(ROOT)/rtl/repair/,cmb_fuse_pkg.sv cmb_fuse_port.sv cmb_fuse_walk.sv \
        cmb_fuse_prog.sv cmb_fuse_ctrl.sv)
MODEL_SRC := $(ROOT)/dv/model/cmb_mem_model.cpp $(ROOT)/dv/model/cmb_fuse_image.cpp
MODEL_HDR := $(ROOT)/dv/model/cmb_mem_model.h $(ROOT)/dv/model/cmb_fuse_image.h
TB_DIR    := $(abspath .)

# The bench wrapper leaves some package constants unused (UNUSEDPARAM).
# Verilator's C++ is compiled as one file (VM_PARALLEL_BUILDS=0), which needs
# no precompiled headers. It and the test program are compiled at -O0, because
# every run here takes seconds and the optimizer would cost more build time
# than it saves.
VFLAGS = --cc --exe --build -Wall -Wno-UNUSEDPARAM --assert -O2 --x-assign unique \
         --x-initial unique -j $(JOBS) --top-module cmb_fuse_tb --prefix Vcmb_fuse_tb \
         -MAKEFLAGS "VM_PARALLEL_BUILDS=0 OPT_FAST=-O0 OPT_GLOBAL=-Og"
CFLAGS = -std=c++17 -I$(ROOT)/dv/model -I$(ROOT)/include

# Every run is stopped after RUN_LIMIT seconds of wall-clock time. Its log ends
# with its exit status, and scripts/summarize.sh judges it.
RUN_LIMIT ?= 1800
RUN       := $(ROOT)/scripts/run_limited.sh $(RUN_LIMIT)

.PHONY: test build clean
.SECONDARY:

# Every line but the cases, counts and exit status reaches the suite output
test: $(foreach b,$(BUILDS),$(BUILD_DIR)/fuse_$(b).log)
	@awk '!/^(PASS|FAIL) / && !/^[0-9]+ passed, [0-9]+ failed$$/ && !/^exit status /' $^
	@$(ROOT)/scripts/summarize.sh $^

build: $(foreach b,$(BUILDS),$(BUILD_DIR)/$(b)/Vcmb_fuse_tb)

$(BUILD_DIR)/%/Vcmb_fuse_tb: cmb_fuse_tb.sv cmb_fuse_test.cpp $(MODEL_SRC) $(MODEL_HDR) \
                            $(wildcard $(ROOT)/rtl/repair/cmb_fuse_*.sv) \
                            $(ROOT)/rtl/pkg/cmb_pkg.sv $(ROOT)/rtl/cfg/%/cmb_cfg_pkg.sv
	@mkdir -p $(@D)
	@echo "build $*"
	@$(VERILATOR) $(VFLAGS) -Mdir $(@D) -CFLAGS "$(CFLAGS)" $(call rtl,$*) cmb_fuse_tb.sv \
	  $(TB_DIR)/cmb_fuse_test.cpp $(MODEL_SRC) > $(@D)/verilate.log 2>&1 \
	  || (tail -n 40 $(@D)/verilate.log; echo "BUILD FAILED"; exit 1)

$(BUILD_DIR)/fuse_%.log: $(BUILD_DIR)/%/Vcmb_fuse_tb
	@rm -f $@; $(RUN) $@ $< --images=$(IMAGES) +verilator+rand+reset+2 +verilator+seed+1

clean:
	rm -rf $(BUILD_DIR)
