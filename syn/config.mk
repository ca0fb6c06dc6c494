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
# read_slang otherwise infers every unpacked array as a memory, and per-entry
# arrays written in loops become memories with hundreds of write ports that
# the memory passes take hours over. The arrays that are RAMs are macros
# behind the RAM wrappers, so every inferred array stays in flops.
export SYNTH_SLANG_ARGS    = --no-implicit-memories
# The SAT-based share pass ran for over 20 minutes on this design without
# finishing, with arrays in flops as well as with inferred memories, so
# resource sharing is left to the RTL.
export SYNTH_ARGS          = -noabc -noshare
# Every module above 1,000 NAND2 equivalents keeps its own hierarchy, so ABC
# maps each unit alone. Flat, ABC got the whole slice as one netlist of about
# 1.3 million generic gates and did not finish. Note that the flow's first
# coarse pass with the hierarchy kept does not take SYNTH_ARGS, so the share
# pass still runs there (about 25 minutes on the slice).
export SYNTH_HIERARCHICAL  = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000
export ABC_AREA            = 0
export ADDER_MAP_FILE      =

# RAM MACROS
SYN_MACROS                 = fakeram7_64x256 fakeram7_256x256 fakeram7_128x64 fakeregfile_128x64
export ADDITIONAL_LEFS     = $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS     = $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY     = fake.*
export MACRO_PLACE_HALO    = 2 2

# CORNERS
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The machine is shared, so the flow's tools take four threads at most.
export NUM_CORES           ?= 4

# FLOORPLAN (used only by a layout run)
export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.55
