SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(DESIGN_CONFIG))))
REPO_DIR := $(abspath $(SYN_DIR)/..)

# BUILD AND UNIT
BUILD ?= default
UNIT ?= cmb_top # or one block, such as cmb_sequencer or cmb_regfile
INST ?= 0 # instance index when UNIT is cmb_wrapper

export PLATFORM = asap7
export DESIGN_NAME = $(strip $(UNIT))
export DESIGN_NICKNAME = cmb_$(strip $(BUILD))
export FLOW_VARIANT = $(DESIGN_NAME)$(if $(filter cmb_wrapper,$(DESIGN_NAME)),_$(strip $(INST)))

# SOURCES
# A build list names the unit list with -F, so the entries of the unit list are
# relative to its own folder, and the tree nests one level only. The lists are
# read without helper functions, because the flow expands every variable of
# this file once without arguments.
BUILD_ENTRIES := $(filter-out -F,$(shell sed -e 's://.*::' $(REPO_DIR)/rtl/cmb_$(strip $(BUILD)).f))
export VERILOG_FILES := $(addprefix $(REPO_DIR)/,$(foreach entry,$(BUILD_ENTRIES),$(if $(filter %.f,$(entry)),$(addprefix \
  $(dir $(entry)),$(shell sed -e 's://.*::' $(REPO_DIR)/$(entry))),$(entry))))
ifeq ($(DESIGN_NAME),cmb_wrapper)
export VERILOG_TOP_PARAMS = INST_IDX $(strip $(INST))
endif
export SDC_FILE = $(SYN_DIR)/constraints.sdc

# Slack per corner and clock, and the routed nets, for scripts/pnr_report.py
export POST_FINAL_REPORT_TCL = $(REPO_DIR)/scripts/pnr_timing.tcl

# MACROS
# The layout top of the pnr build carries one fakeram macro per instance.
PNR_MACROS = fakeram7_256x32 fakeram7_64x21 fakeram7_128x64 fakeram7_2048x39
ifeq ($(DESIGN_NAME),cmb_pnr_top)
export ADDITIONAL_LEFS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
endif

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_MEMORY_MAX_BITS = 4096
export ADDER_MAP_FILE :=

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
