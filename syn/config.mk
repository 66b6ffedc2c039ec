# Pyroxenite-ICT layout settings

# Design and netlist. The make call names the top and its synthesized netlist.
LAYOUT_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR   := $(abspath $(LAYOUT_DIR)/..)

export PLATFORM            = asap7
export DESIGN_NAME        ?= pxt_top
export DESIGN_NICKNAME    ?= $(DESIGN_NAME)
export SYNTH_NETLIST_FILES ?= $(REPO_DIR)/build/syn/$(DESIGN_NAME)/$(DESIGN_NAME).v
export SDC_FILE            = $(LAYOUT_DIR)/layout.sdc

# RAM macros of the wrappers in rtl/common, one model each in dv/macros
MACRO_NAMES := $(sort $(basename $(notdir $(wildcard $(REPO_DIR)/dv/macros/fake*.sv))))
MACRO_DIR    = $(PLATFORM_DIR)
export ADDITIONAL_LEFS = $(foreach m,$(MACRO_NAMES),$(MACRO_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACRO_NAMES),$(MACRO_DIR)/lib/NLDM/$(m).lib)

# The macros have no layout of their own
export GDS_ALLOW_EMPTY = fake.*

# Corners: setup closes at WC, hold at BC. The macro libraries have one
# corner only, so both lists carry them.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2

# Close the open strip between macro pins and their power rails, see
# macro_edge_blockage.tcl
export PRE_GLOBAL_ROUTE_TCL = $(LAYOUT_DIR)/macro_edge_blockage.tcl

# Timing repair
export HOLD_SLACK_MARGIN  ?= 20
export SETUP_SLACK_MARGIN ?= 0
export TNS_END_PERCENT    ?= 100

# Reset pins are timed from CTS on, see layout.sdc
export PRE_CTS_TCL          = $(LAYOUT_DIR)/restore_reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/corner_report.tcl
