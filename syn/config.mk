# ============================================================================
# config.mk : layout settings of one unit on ASAP7
# ============================================================================

# UNIT names the unit (fb for bcy_fb) and NETLIST its synthesized netlist;
# both come from the make command line.
SYN_DIR                   := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

export PLATFORM             = asap7
export DESIGN_NAME          = bcy_$(UNIT)
export DESIGN_NICKNAME      = bcy_$(UNIT)
export SYNTH_NETLIST_FILES  = $(abspath $(NETLIST))
export SDC_FILE             = $(SYN_DIR)constraints.sdc

# The flow runs a copy of the constraints, away from the budgets beside them
export BCY_BUDGETS          = $(SYN_DIR)budgets.sdc

# The reset is timed once the flow buffers it
export BCY_LAYOUT           = 1

# ----------------------------------------------------------------------------
# Corners and macros
# ----------------------------------------------------------------------------

export CORNER               = WC
export CORNERS              = WC BC

export ADDITIONAL_LEFS      = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS      = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO     = 2 2
export GDS_ALLOW_EMPTY      = fake.*

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

export CORE_UTILIZATION    ?= 50
export CORE_ASPECT_RATIO   ?= 1
export CORE_MARGIN         ?= 2
export PLACE_DENSITY       ?= 0.60

# Some units have over 10,000 port bits, more than every second track of the
# die edge holds, so pins may take every track.
export PLACE_PINS_ARGS     ?= -min_distance 1 -min_distance_in_tracks

# ----------------------------------------------------------------------------
# Repair and reports
# ----------------------------------------------------------------------------

# Hold is padded by a few picoseconds because the estimate before routing
# reads slightly more hold slack than extraction finds afterwards.
export HOLD_SLACK_MARGIN   ?= 5

export POST_FINAL_REPORT_TCL = $(SYN_DIR)report_corners.tcl

# ----------------------------------------------------------------------------
# Unit settings
# ----------------------------------------------------------------------------

-include $(SYN_DIR)$(UNIT)/config.mk
