# OpenROAD flow settings for mhn_slice on asap7 (make synth).

export PLATFORM            = asap7
export DESIGN_NAME         = mhn_slice
export DESIGN_NICKNAME     = mhn_slice

export PROJECT_HOME       ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES       = $(addprefix $(PROJECT_HOME)/,$(shell cat $(PROJECT_HOME)/rtl/mhn_slice.f))
export VERILOG_INCLUDE_DIRS = $(PROJECT_HOME)/rtl
export SDC_FILE            = $(PROJECT_HOME)/syn/constraints.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND  = slang
# The SAT-based share pass ran for over 25 minutes on this design without
# finishing, so resource sharing is left to the RTL.
export SYNTH_ARGS          = -noabc -noshare
export ADDER_MAP_FILE      =

# Arrays that stay in flops (doc/microarchitecture.rst, Storage) are inferred
# as memories and mapped to flops, so the limit must clear the largest one.
export SYNTH_MEMORY_MAX_BITS = 32768

# RAM MACROS
SYN_MACROS                 = fakeram7_64x256 fakeram7_256x256 fakeram7_128x64
export ADDITIONAL_LEFS     = $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS     = $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY     = fake.*
export MACRO_PLACE_HALO    = 2 2

# CORNERS
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN (used only by a layout run)
export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.55
