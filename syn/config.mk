# =============================================================================
# config.mk : ASAP7 synthesis and layout settings for Gravina-BDT
# =============================================================================

# SYN_LANES selects the build: 32 is the shipped block, 8 the reduced build
SYN_LANES ?= 32

export DESIGN_NAME     = gv_top
export DESIGN_NICKNAME = gv_top_$(SYN_LANES)
export PLATFORM        = asap7

GV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export VERILOG_FILES := $(addprefix $(GV_ROOT)/,$(filter %.sv,$(shell sed -e 's://.*::' $(GV_ROOT)/rtl/gv.f)))
export VERILOG_DEFINES    = -D GV_ASAP7
export VERILOG_TOP_PARAMS = TREE_LANES $(SYN_LANES)
export SDC_FILE           = $(GV_ROOT)/syn/constraint.sdc

# Frontend and mapping
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =
# Units above the flow's minimum keep size stay separate, so cells are reported per unit
export SYNTH_HIERARCHICAL = 1

# Macros instantiated by the RAM wrappers, one platform shape per name
GV_MACROS = fakeram7_64x25 fakeram7_256x32 fakeram7_256x256 fakeram7_2048x39 fakeregfile_64x64 fakeregfile_128x64

export ADDITIONAL_LEFS = $(foreach m,$(GV_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(GV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# The mass-squared term tables are constant ROMs of up to 7,296 bits that map to
# logic. Every RAM array above 4,096 bits is already a macro behind the wrapper.
export SYNTH_MEMORY_MAX_BITS = 8192

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Layout
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55
