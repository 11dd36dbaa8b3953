# ============================================================================
# config.mk : Layout settings of the reduced slice build
# ============================================================================

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

export PLATFORM         = asap7
export DESIGN_NAME     ?= mhn_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)_pnr
export SDC_FILE        ?= $(SYN_DIR)/mhn_top.sdc

export VERILOG_DEFINES  = -D MHN_CFG_PNR

# The netlist comes from synthesis outside the flow (SYNTH_NETLIST_FILES)
export VERILOG_FILES   ?= $(SYNTH_NETLIST_FILES)
export NUM_CORES       ?= 4

# ----------------------------------------------------------------------------
# Corners and macros
# ----------------------------------------------------------------------------

export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeram7_128x64.lef \
                          $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib \
                          $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY  = fake.*

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------

# Recovery and removal on the clear pins are timed once the reset net has
# been buffered in placement
export PRE_CTS_TCL      = $(SYN_DIR)/time_resets.tcl

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------

export POST_FINAL_REPORT_TCL = $(SYN_DIR)/final_report.tcl
