# ============================================================================
# layout.mk
# OpenROAD-flow-scripts configuration for every top on ASAP7
# ============================================================================

LAYOUT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
# LAYOUT_TOP names the top (aks_lpm_single, for example), LAYOUT_SDC the
# constraints of its block, and SYNTH_NETLIST_FILES its gate netlist from
# synthesis
export PLATFORM    = asap7
export DESIGN_NAME = $(LAYOUT_TOP)
export SDC_FILE    = $(LAYOUT_SDC)

ifeq ($(strip $(LAYOUT_TOP)),)
  $(error LAYOUT_TOP is not set)
endif
ifeq ($(strip $(LAYOUT_SDC)),)
  $(error LAYOUT_SDC is not set)
endif

# ----------------------------------------------------------------------------
# RAM macros
# ----------------------------------------------------------------------------
LAYOUT_MACROS_aks_lpm_single := fakeram7_256x256 fakeregfile_128x64
LAYOUT_MACROS_aks_lpm_vrf    := fakeram7_256x256 fakeregfile_128x64
LAYOUT_MACROS_aks_acl        := fakeram7_256x32 fakeregfile_128x64
LAYOUT_MACROS_aks_ecmp       := fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64
LAYOUT_MACROS := $(LAYOUT_MACROS_$(LAYOUT_TOP))

export ADDITIONAL_LEFS = $(foreach name,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(name).lef)
export ADDITIONAL_LIBS = $(foreach name,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(name).lib)

# The macros have no layout of their own in the platform's GDS
export GDS_ALLOW_EMPTY = fake.*

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
# The macros have one Liberty corner, which serves both
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION  ?= 45
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN       ?= 2
export PLACE_DENSITY     ?= 0.60
export MACRO_PLACE_HALO   = 2 2

# Each macro is moved so that no via track crosses its edge pins
export POST_MACRO_PLACE_TCL = $(LAYOUT_DIR)/layout_macro_snap.tcl

# ----------------------------------------------------------------------------
# Repair
# ----------------------------------------------------------------------------
# Hold is repaired to 20 ps of slack, because it is repaired on global-route
# estimates and signed off on extracted wires
export HOLD_SLACK_MARGIN = 20

# ----------------------------------------------------------------------------
# Timing hooks
# ----------------------------------------------------------------------------
# The synchronized reset reaches every register unbuffered until placement
# repair, so steps before then time data pins alone
export PRE_FLOORPLAN_TCL    = $(LAYOUT_DIR)/layout_data_pins.tcl
export POST_FLOORPLAN_TCL   = $(LAYOUT_DIR)/layout_all_pins.tcl
export PRE_GLOBAL_PLACE_TCL = $(LAYOUT_DIR)/layout_data_pins.tcl

# Per-corner slack, routing state and area of the finished layout
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/layout_report.tcl
