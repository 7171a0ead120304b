# Layout of one unit through the stock flow, on top of the synthesis settings

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# Floorplan
ifeq ($(DESIGN_NICKNAME),ith_mem_window_ctx2)
# Each of its 640 limit outputs needs about 100 ps of hold buffers at BC,
# which add 44 % to its area after clock tree synthesis. In a 40 % core the
# global router found no room for them beside the output pins.
export CORE_UTILIZATION ?= 25
endif
ifeq ($(DESIGN_NICKNAME),ith_bpc_banks)
# Its 16 fakeram7_2048x39 (20 x 167 um) are 98 % of its area. In a square 40 %
# core, 372 um wide, the detailed router held 15 GB halfway through its first
# iteration, so the core is cut to fit two rows of eight macros.
export CORE_UTILIZATION ?= 60
export CORE_ASPECT_RATIO ?= 1.5
endif
# Its 1,607 ports on 325 um2 of cells outnumber the pin slots of a 40 % core
ifeq ($(DESIGN_NICKNAME),ith_pack_table)
export CORE_UTILIZATION ?= 15
endif
# Its 1,502 ports on 487 um2 of cells outnumber the pin slots of a 40 % core
ifeq ($(DESIGN_NICKNAME),ith_pack_plan)
export CORE_UTILIZATION ?= 25
endif
# Clock tree synthesis put 9,536 hold buffers into its 40 % core and left it at 75 %, too full for the global router
ifeq ($(DESIGN_NICKNAME),ith_pack_setup)
export CORE_UTILIZATION ?= 25
endif
# Its 160 RAM macros and their halos took 77 % of a 40 % core, which left the power grid a 1 um channel it could not reach
ifeq ($(DESIGN_NICKNAME),ith_vdwt_write_ctx2)
export CORE_UTILIZATION ?= 30
endif
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# The reset cut of the SDC is lifted before clock tree synthesis
export PRE_CTS_TCL = $(SYN_DIR)/pnr_cts.tcl

# Hold is repaired to 40 ps above zero after clock tree synthesis and after
# global routing, because the extracted layout of the final report has 13 to
# over 42 ps less hold slack than the estimates that those repairs see
export HOLD_SLACK_MARGIN = 40

# An output of ith_sched_ctx1 lost 42.2 ps to extraction and failed by 2.2 ps
ifeq ($(DESIGN_NICKNAME),ith_sched_ctx1)
export HOLD_SLACK_MARGIN = 60
endif

# Placement buffers the reset net as a chain while its recovery is still cut,
# and the worst path of these runs is a reset recovery through that chain:
# ith_bpc_rate had 0.4 ps left after global routing, ith_csr -2.5 ps on the
# extracted layout, ith_jobq_ctx2 and ith_rda_hull failed after global
# routing. Their setup repairs aim 50 ps above zero, which rebuffers the chain.
ifneq ($(filter $(DESIGN_NICKNAME),ith_bpc_rate ith_csr ith_jobq_ctx2 ith_rda_hull ith_bpc_walk ith_ingest_ctx1),)
export SETUP_SLACK_MARGIN = 50
endif

# Neither hold repair stops at the resizer's cap on inserted buffers
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/pnr_hold_cap.tcl

# Slack per corner on the extracted layout
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr_corners.tcl
