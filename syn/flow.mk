BG_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# A config sets BG_BUILD and, for a block other than the TLB block, its top and file list.
BG_TOP ?= bg_tlb_top
BG_FILE_LIST ?= rtl/bg_tlb.f
BG_NICKNAME ?= bg_tlb_$(BG_BUILD)
BG_PARAMETER_LIST ?= rtl/bg_$(BG_BUILD).f

export PLATFORM = asap7
export DESIGN_NAME = $(BG_TOP)
export DESIGN_NICKNAME = $(BG_NICKNAME)

# SOURCES AND PARAMETERS
# The file list and the top parameters are read from the same .f files that lint and simulation use.
export VERILOG_FILES := $(addprefix $(BG_ROOT)/,$(filter %.sv,$(shell cat $(BG_ROOT)/$(BG_FILE_LIST))))
export VERILOG_TOP_PARAMS := $(shell sed -n 's/^-G\([A-Z_]*\)=\([0-9]*\)$$/\1 \2/p' $(BG_ROOT)/$(BG_PARAMETER_LIST))
export VERILOG_DEFINES = -D BG_ASAP7
export SDC_FILE = $(BG_ROOT)/syn/constraints.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
export ADDITIONAL_LEFS = $(foreach macro,$(BG_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BG_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# TIMING REPAIR
# Hold is repaired with margin before detailed routing, so that the routed parasitics cannot
# take a path that was fixed to exactly zero below it. ASAP7 units are picoseconds.
export HOLD_SLACK_MARGIN = 20

# FLOORPLAN
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
