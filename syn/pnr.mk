# Layout of one unit through the stock flow, on top of the synthesis settings

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# Floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Sub-units whose ports outnumber the pin slots of a 40 % core get a larger one
# (1,651 and 1,489 ports on 291 and 365 um2 of cells)
ifeq ($(DESIGN_NAME),ith_pack_table)
  export CORE_UTILIZATION = 15
endif
ifeq ($(DESIGN_NAME),ith_pack_plan)
  export CORE_UTILIZATION = 25
endif

# The reset cut of the SDC is lifted before clock tree synthesis
export PRE_CTS_TCL = $(SYN_DIR)/pnr_cts.tcl

# Hold is repaired to 20 ps above zero after clock tree synthesis and after
# global routing, because the extracted wires of the final report are slower
# than the estimates that those repairs see
export HOLD_SLACK_MARGIN = 20

# Slack per corner on the extracted layout
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr_corners.tcl
