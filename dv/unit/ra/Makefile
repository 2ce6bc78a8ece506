ROOT      ?= $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/dv-ra
VERILATOR ?= verilator
CXX       ?= g++
JOBS      ?= 1
MAPS      ?= 2000
SEED      ?= 1
LOGS      ?= model warnings ra

# Package, primitives from the unit list, the analysis and its submodules by name
RTL := $(ROOT)/rtl/pkg/cmb_pkg.sv $(addprefix $(ROOT)/rtl/,$(filter prim/%,$(shell cat $(ROOT)/rtl/cmb_units.f))) \
       $(wildcard $(ROOT)/rtl/repair/cmb_ra*.sv)
MODEL_SRC := $(ROOT)/dv/model/cmb_mem_model.cpp $(ROOT)/dv/model/cmb_ra_model.cpp
MODEL_HDR := $(ROOT)/dv/model/cmb_mem_model.h $(ROOT)/dv/model/cmb_ra_model.h $(abspath cmb_ra_test_common.h)
TB_DIR    := $(abspath .)

# Warnings do not stop the build, because the lanes cover spare configurations
# that no shipped build has. They are counted as one failing case instead.
# Verilator's C++ is compiled as one file (VM_PARALLEL_BUILDS=0), which needs
# no precompiled headers. It, the model and the model test are compiled at -Og,
# which builds in two thirds of the -O1 time and runs about a tenth slower. At
# -O0 the 2,000 maps run three and a half times longer, which is more than the
# build saves.
VFLAGS = --cc --exe --build -Wall -Wno-fatal --assert -O2 --x-assign unique --x-initial unique \
         -j $(JOBS) --top-module cmb_ra_tb --prefix Vcmb_ra_tb \
         -MAKEFLAGS "VM_PARALLEL_BUILDS=0 OPT_FAST=-Og OPT_GLOBAL=-Og"
CFLAGS = -std=c++17 -I$(ROOT)/dv/model

# Every run is stopped after RUN_LIMIT seconds of wall-clock time. Its log ends
# with its exit status, and scripts/summarize.sh judges it.
RUN_LIMIT ?= 1800
RUN       := $(ROOT)/scripts/run_limited.sh $(RUN_LIMIT)

.PHONY: test build clean
.SECONDARY:

# Everything but the cases, counts and exit status reaches the suite output, so
# the rate table and the misses are seen there.
test: $(addprefix $(BUILD_DIR)/,$(addsuffix .log,$(LOGS)))
	@awk '!/^(PASS|FAIL) / && !/^[0-9]+ passed, [0-9]+ failed$$/ && !/^exit status /' $^
	@$(ROOT)/scripts/summarize.sh $^

build: $(BUILD_DIR)/model/cmb_ra_model_test $(BUILD_DIR)/obj/Vcmb_ra_tb

$(BUILD_DIR)/model/cmb_ra_model_test: cmb_ra_model_test.cpp $(MODEL_SRC) $(MODEL_HDR)
	@mkdir -p $(@D)
	$(CXX) -Og $(CFLAGS) -Wall -Wextra $(MODEL_SRC) cmb_ra_model_test.cpp -o $@ > $(@D)/build.log 2>&1 \
	  || (cat $(@D)/build.log; echo "BUILD FAILED"; exit 1)

$(BUILD_DIR)/obj/Vcmb_ra_tb: cmb_ra_tb.sv cmb_ra_test.cpp $(RTL) $(MODEL_SRC) $(MODEL_HDR)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) -Mdir $(@D) -CFLAGS "$(CFLAGS)" $(RTL) cmb_ra_tb.sv \
	  $(TB_DIR)/cmb_ra_test.cpp $(MODEL_SRC) > $(@D)/verilate.log 2>&1 \
	  || (tail -n 40 $(@D)/verilate.log; echo "BUILD FAILED"; exit 1)

$(BUILD_DIR)/model.log: $(BUILD_DIR)/model/cmb_ra_model_test
	@rm -f $@; $(RUN) $@ $<

$(BUILD_DIR)/warnings.log: $(BUILD_DIR)/obj/Vcmb_ra_tb
	@rm -f $@; $(RUN) $@ sh -c 'n=$$(grep -c "^%Warning" $(BUILD_DIR)/obj/verilate.log); \
	  if [ "$$n" -eq 0 ]; then echo "PASS ra_verilator_warnings"; echo "1 passed, 0 failed"; \
	  else grep -A3 "^%Warning" $(BUILD_DIR)/obj/verilate.log; \
	    echo "FAIL ra_verilator_warnings  $$n warnings over all spare configurations"; \
	    echo "0 passed, 1 failed"; exit 1; fi'

$(BUILD_DIR)/ra.log: $(BUILD_DIR)/obj/Vcmb_ra_tb
	@rm -f $@; $(RUN) $@ $< --maps=$(MAPS) +verilator+rand+reset+2 +verilator+seed+$(SEED)

clean:
	rm -rf $(BUILD_DIR)
