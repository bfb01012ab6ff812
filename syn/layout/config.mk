# =============================================================================
# config.mk : layout settings of the codec tops at M = 32
# =============================================================================

# The top (DMG_TOP) and its synthesized netlist (DMG_NETLIST) are given on
# the command line, so both tops share these settings.
LAYOUT_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

ifeq ($(strip $(DMG_TOP)),)
  $(error DMG_TOP names no top)
endif
ifeq ($(strip $(DMG_NETLIST)),)
  $(error DMG_NETLIST names no netlist)
endif

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM            = ihp-sg13g2
export DESIGN_NAME         = $(DMG_TOP)
export DESIGN_NICKNAME     = $(DMG_TOP)
export VERILOG_FILES       = $(DMG_NETLIST)
export SYNTH_NETLIST_FILES = $(DMG_NETLIST)
export SDC_FILE            = $(LAYOUT_DIR)/../dmg.sdc

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
# Slow is 1.08 V at 125 C and fast is 1.32 V at -40 C, from the platform
export CORNERS             = slow fast

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
# About 7.0 mm2 of cells at M = 32 with two row processors on a 15.3 mm2
# core, near 46 % before the buffers of repair and the clock tree. The 20 um
# margin holds the power ring.
export DIE_AREA            = 0 0 3950 3950
export CORE_AREA           = 20 20 3930 3930

# -----------------------------------------------------------------------------
# Placement
# -----------------------------------------------------------------------------
export PLACE_DENSITY       = 0.60

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
export SETUP_SLACK_MARGIN  = 0
export HOLD_SLACK_MARGIN   = 0.2
export TNS_END_PERCENT     = 100

# The reset is cut when the flow first reads the constraints, because its
# net is unbuffered until placement builds the tree. Recovery, removal and
# the reset term of the outputs are timed from the clock tree step on.
export PRE_SYNTH_TCL       = $(LAYOUT_DIR)/cut_reset.tcl
export PRE_CTS_TCL         = $(LAYOUT_DIR)/time_reset.tcl

# -----------------------------------------------------------------------------
# Finish
# -----------------------------------------------------------------------------
# Filler cells only, because the decap cells break rule M1.b of the kit's DRC
export FILL_CELLS          = sg13g2_fill_1 sg13g2_fill_2
export USE_FILL            = 1

# Setup and hold at each corner, and nets without wires
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/corner_reports.tcl
