# =============================================================================
# config.mk : OpenROAD flow configuration, ASAP7
# =============================================================================

SYN_DIR  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ROOT_DIR := $(abspath $(SYN_DIR)/..)

# -----------------------------------------------------------------------------
# Reduced sizes
# -----------------------------------------------------------------------------
# PNR_UNIT names the module that the layout takes through the flow, at the
# sizes below. Without it the flow synthesizes sre_top at the default sizes.
# At these sizes every heavy and light RAM is still above the flop limit, so
# the fakeregfile_128x64 tiles stay in the layout as macros. Two sub-tables
# keep sre_heavy near 24k cells. At four it was 41.6k cells and went past
# 19 GB in detailed routing. sre_hash holds both copies of the matrices and is
# 56,751 cells after synthesis at these sizes.
PNR_UNIT           ?=
PNR_HEAVY_TABLES   := 2
PNR_HEAVY_DEPTH    := 128
PNR_LIGHT_COUNTERS := 1024

# size parameters each module declares
SIZES_ALL          := HEAVY_TABLES $(PNR_HEAVY_TABLES) HEAVY_DEPTH $(PNR_HEAVY_DEPTH) \
                      LIGHT_COUNTERS $(PNR_LIGHT_COUNTERS)
sizes_sre_top      := $(SIZES_ALL)
sizes_sre_hash     := $(SIZES_ALL)
sizes_sre_heavy    := $(SIZES_ALL)
sizes_sre_export   := $(SIZES_ALL)
sizes_sre_csr      := $(SIZES_ALL)
sizes_sre_light    := LIGHT_COUNTERS $(PNR_LIGHT_COUNTERS)
sizes_sre_epoch    := HEAVY_DEPTH $(PNR_HEAVY_DEPTH) LIGHT_COUNTERS $(PNR_LIGHT_COUNTERS)
sizes_sre_ingress  :=
sizes_sre_query    :=

# -----------------------------------------------------------------------------
# Full sizes
# -----------------------------------------------------------------------------
# SYNTH_TOP names the block that synthesis takes whole when PNR_UNIT is empty.
# The sketch runs at its RTL defaults and the TCP monitor at the sizes below,
# which give 128 connection table tiles, 64 tiles per tracker bank and 8 event
# FIFO tiles.
SYNTH_TOP               ?= sre_top
TCPM_CONN_ENTRIES       := 4096
TCPM_TRACK_SLOTS        := 4096
TCPM_EVT_DEPTH          := 128
full_sizes_sre_tcpm_top := CONN_ENTRIES $(TCPM_CONN_ENTRIES) TRACK_SLOTS $(TCPM_TRACK_SLOTS) \
                           EVT_DEPTH $(TCPM_EVT_DEPTH)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
# The TCP monitor has a file list, an include folder and a results folder of
# its own.
tcpm_design                 = $(filter sre_tcpm_%,$(DESIGN_NAME))

export DESIGN_NAME          = $(or $(PNR_UNIT),$(SYNTH_TOP))
export DESIGN_NICKNAME      = $(if $(tcpm_design),sre_tcpm,sre)
export PLATFORM             = asap7

file_list                   = $(ROOT_DIR)/rtl/$(if $(tcpm_design),sre_tcpm.f,sre.f)
export VERILOG_FILES        = $(addprefix $(ROOT_DIR)/,$(shell sed -n 's|^\([a-z][^ +]*\.v\)$$|\1|p' $(file_list))) \
                              $(SYN_DIR)/fakeregfile_128x64_bb.v
export VERILOG_INCLUDE_DIRS = $(ROOT_DIR)/rtl$(if $(tcpm_design), $(ROOT_DIR)/rtl/tcpm)
export VERILOG_TOP_PARAMS   = $(if $(PNR_UNIT),$(sizes_$(PNR_UNIT)),$(full_sizes_$(SYNTH_TOP)))
export SDC_FILE             = $(SYN_DIR)/constraints.sdc

# The SDC times rst_n only in a layout run, where the reset tree is buffered
export SRE_RESET_TIMED      = $(if $(PNR_UNIT),1,0)

# The SDC sources the port groups and the reference pin from here
export SRE_SYN_DIR          = $(SYN_DIR)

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
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION     = 40
export CORE_ASPECT_RATIO    = 1
export CORE_MARGIN          = 2
export PLACE_DENSITY        = 0.60

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
# Hold is repaired to 20 ps of slack after CTS and after global routing,
# because the detailed routes that follow are never repaired. A flop that
# drives a tile pin with no gate between sits against a 50 ps library hold
# time, and the detailed routes of sre_light took 7 ps from such a path.
export HOLD_SLACK_MARGIN    = 20

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr_final.tcl
