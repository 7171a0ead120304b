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

# The reset cut of the SDC is lifted before clock tree synthesis, and the
# hold repairs after it and after global routing may insert more buffers
export PRE_CTS_TCL = $(SYN_DIR)/pnr_cts.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/pnr_repair.tcl

# Slack per corner on the extracted layout
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr_corners.tcl
