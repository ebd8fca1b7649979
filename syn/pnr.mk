# Layout of one unit of a leaf and a plane

include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

# Floorplan and placement
export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.55

# Timing repair
export TNS_END_PERCENT = 100
export SETUP_SLACK_MARGIN = 10
export HOLD_SLACK_MARGIN = 10
