# ASAP7 layout of one unit

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# Give a unit with more port bits than its die's edge holds at 40% a larger die.
# Pins sit two tracks apart on M4 and M5, about ten per um of edge, and the
# engine's update stage (7,543 port bits) and the detector's input feed (3,059)
# get a die with room for 10% more.
ifeq ($(UNIT),engine_update)
export CORE_UTILIZATION = 8
endif
ifeq ($(UNIT),det_feed)
export CORE_UTILIZATION = 25
endif

# Repair every violating endpoint, and fix hold with 20 ps to spare at the
# fast corner, which the clock tree's own skew eats into after routing
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 20
export SETUP_SLACK_MARGIN = 0

# Hold repair of units whose inputs enter flops directly, such as the
# detector's LLR tree with 908 such inputs, needs more buffers than the
# flow's cap of 20% of the instances
export MK_REPAIR_BUFFER_PERCENT = 100
export PRE_CTS_TCL = $(REPO_DIR)/syn/pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(REPO_DIR)/syn/pnr_repair.tcl
