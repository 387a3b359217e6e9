# ============================================================================
# config.mk
# Layout settings of the three blocks on ASAP7
# ============================================================================

FR_SYN_DIR  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# The make target names the block: its top module, nickname, synthesized
# netlist and macro placement script.
FR_REQUIRED := FR_DESIGN FR_NICKNAME FR_NETLIST FR_MACROS
$(foreach name,$(FR_REQUIRED),$(if $($(name)),,$(error $(name) is not set)))

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM            = asap7
export DESIGN_NAME         = $(FR_DESIGN)
export DESIGN_NICKNAME     = $(FR_NICKNAME)

# The netlist of synthesis stands in for the flow's own synthesis step, and
# the layout reads the same constraints.
export VERILOG_FILES       = $(FR_NETLIST)
export SYNTH_NETLIST_FILES = $(FR_NETLIST)
export SDC_FILE            = $(FR_SYN_DIR)/fr_top.sdc

# ----------------------------------------------------------------------------
# Register file macros
# ----------------------------------------------------------------------------
# Both blocks take their RAMs over 4,096 bits from the same register file.
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

# The platform's register files carry no layout, so their GDS cells stay empty.
export GDS_ALLOW_EMPTY     = fake.*

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
# The macro Liberty file holds one corner, and is read at both.
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION    = 50
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY       = 0.60
export MACRO_PLACE_HALO    = 2 2
export MACRO_PLACEMENT_TCL = $(abspath $(FR_MACROS))

# ----------------------------------------------------------------------------
# Timing
# ----------------------------------------------------------------------------
# The reset nets are buffered from placement on, so recovery and removal are
# timed at the reset pins as well.
export FR_RESET_TREE       = 1

# Every stage that times or repairs the layout follows the clear arcs, so the
# paths from the datapath reset register through the reset tree to data pins
# and ports are timed and repaired like any other.
FR_CLEAR_ARCS              = $(FR_SYN_DIR)/clear_arcs.tcl
export PRE_FLOORPLAN_TCL                = $(FR_CLEAR_ARCS)
export PRE_GLOBAL_PLACE_TCL             = $(FR_CLEAR_ARCS)
export PRE_RESIZE_TCL                   = $(FR_CLEAR_ARCS)
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(FR_CLEAR_ARCS)
export PRE_CTS_TCL                      = $(FR_CLEAR_ARCS)
export PRE_GLOBAL_ROUTE_TCL             = $(FR_CLEAR_ARCS)
export PRE_DETAIL_ROUTE_TCL             = $(FR_CLEAR_ARCS)
export PRE_FINAL_REPORT_TCL             = $(FR_CLEAR_ARCS)

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
# Slack by corner, routing and size after the final extraction
export POST_FINAL_REPORT_TCL = $(FR_SYN_DIR)/signoff.tcl
