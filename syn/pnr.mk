# Layout of one unit through the stock flow, on top of the synthesis settings

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# Floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# The reset cut of the SDC is lifted before clock tree synthesis, and the
# hold repairs after it and after global routing may insert more buffers
export PRE_CTS_TCL = $(SYN_DIR)/pnr_cts.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/pnr_repair.tcl

# Slack per corner on the extracted layout
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr_corners.tcl
