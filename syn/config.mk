# ============================================================================
# config.mk : layout settings of the layout slice on ASAP7
# ============================================================================

LAYOUT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# ============================================================================
# Design
# ============================================================================

export PLATFORM        = asap7
export DESIGN_NAME     ?= tsp_slice
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# The netlist comes from synthesis (SYNTH_NETLIST_FILES on the command line),
# so the flow's own synthesis is never run.
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE      = $(LAYOUT_DIR)constraints.sdc

include $(LAYOUT_DIR)macros.mk

# ============================================================================
# Corners
# ============================================================================

# Setup is signed off at WC (SS, 0.63 V, 100 C) and hold at BC (FF, 0.77 V,
# 25 C); the macros have one library, which serves both.
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Floorplan and placement
# ============================================================================

# A unit whose ports need more edge than a 40% core leaves gets a square die
# set by its pins instead, 2% to 5% above the perimeter that pin placement
# asks for (PPL-0024) with pins on every second track. The ingress keeps the
# smaller margin to shorten its path from the REQ port to its candidate.
DIE_SIDE_tsp_slice_pipe_data = 124
DIE_SIDE_tsp_slice_arb       = 162
DIE_SIDE_tsp_slice_pipe_tag  = 148
DIE_SIDE_tsp_slice_ingress   = 198
DIE_SIDE_tsp_mig_engine      = 510
DIE_SIDE_tsp_page_filter     = 336
DIE_SIDE_tsp_slice_link      = 74
DIE_SIDE_tsp_io_bridge       = 497
DIE_SIDE_tsp_ctrl            = 324
DIE_SIDE_tsp_mem_master      = 148

# The reset synchronizer's few cells leave a core too narrow for the power
# straps, so it gets the smallest die that takes them.
DIE_SIDE_tsp_rst_sync        = 20

DIE_SIDE := $(DIE_SIDE_$(DESIGN_NAME))
ifneq ($(DIE_SIDE),)
export DIE_AREA           = 0 0 $(DIE_SIDE) $(DIE_SIDE)
export CORE_AREA          = 2 2 $(shell echo $$(( $(DIE_SIDE) - 2 ))) $(shell echo $$(( $(DIE_SIDE) - 2 )))
else
export CORE_UTILIZATION   = 40
endif
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY      = 0.60
export MACRO_PLACE_HALO   = 4 4

# ============================================================================
# Repair
# ============================================================================

# Hold repair aims at 40 ps in the flow's own steps and at 60 ps in the hook
# after global routing, because the fast corner's hold slack after detailed
# routing has come out up to 54 ps below the estimate from global routing.
export HOLD_SLACK_MARGIN  = 40
export POST_GLOBAL_ROUTE_TCL = $(LAYOUT_DIR)hold_repair.tcl
export TNS_END_PERCENT    = 100

# ============================================================================
# Reset
# ============================================================================

# The reset net is buffered in placement, so recovery and removal are timed
# from clock tree synthesis on.
export PRE_CTS_TCL = $(LAYOUT_DIR)reset_timing.tcl
