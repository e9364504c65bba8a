# =============================================================================
# config.mk : OpenROAD flow configuration, ASAP7
# =============================================================================

SYN_DIR  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ROOT_DIR := $(abspath $(SYN_DIR)/..)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export DESIGN_NAME          = sre_top
export DESIGN_NICKNAME      = sre
export PLATFORM             = asap7

export VERILOG_FILES        = $(addprefix $(ROOT_DIR)/,$(shell sed -n 's|^\([a-z][^ +]*\.v\)$$|\1|p' $(ROOT_DIR)/rtl/sre.f)) \
                              $(SYN_DIR)/fakeregfile_128x64_bb.v
export VERILOG_INCLUDE_DIRS = $(ROOT_DIR)/rtl
export SDC_FILE             = $(SYN_DIR)/constraints.sdc

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------
export ADDITIONAL_LEFS      = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS      = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY      = fake.*
export MACRO_PLACE_HALO     = 2 2

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_HIERARCHICAL   = 1
# Generic ABC is skipped before Liberty mapping, which gives the shorter heavy
# fetch stage at the slow corner. Without full-adder extraction every adder
# keeps the Kogge-Stone carry map.
export SYNTH_ARGS           = -noabc
export ADDER_MAP_FILE       =

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
