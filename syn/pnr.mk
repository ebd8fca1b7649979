# Layout of one unit of a leaf and a plane

include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

# Floorplan and placement
# The error, configuration and routing units have thousands of pins and few
# cells (about 10,600, 6,600 and 800 um2 of cells for 5,574 pins at two ports
# per leaf). At the usual utilization their die edge holds too few positions,
# so they get a larger die, and pins sit one track apart instead of two.
PIN_LIMITED_UNITS = bpsw_err bpsw_cfg bpsw_route
export CORE_UTILIZATION = $(if $(filter $(BPSW_UNIT),bpsw_route),10,$(if $(filter $(BPSW_UNIT),$(PIN_LIMITED_UNITS)),20,35))
export PLACE_PINS_ARGS = $(if $(filter $(BPSW_UNIT),$(PIN_LIMITED_UNITS)),-min_distance 1 -min_distance_in_tracks)
export PLACE_DENSITY = 0.55

# Timing repair
export TNS_END_PERCENT = 100
export SETUP_SLACK_MARGIN = 10
# The routing unit's outputs leave straight from its lane registers. With a
# 10 ps margin its BC hold ended at -8.5 ps after detailed routing, so it
# repairs hold to 40 ps.
export HOLD_SLACK_MARGIN = $(if $(filter $(BPSW_UNIT),bpsw_route),40,10)
export BPSW_HOLD_BUFFER_PERCENT = 60
export PRE_CTS_TCL = $(BPSW_ROOT)/syn/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(BPSW_ROOT)/syn/repair.tcl
