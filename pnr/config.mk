# ============================================================================
# config.mk : layout settings of the reduced top level and the engine
# ============================================================================

PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# ============================================================================
# Design
# ============================================================================
# PNR_DESIGN picks the layout: top (ino_rxd_top at the layout build) or
# factor (ino_factor_engine at D = 64). PNR_NETLIST is the synthesized netlist.
PNR_DESIGN ?= top

ifeq ($(PNR_DESIGN),top)
  export DESIGN_NAME      = ino_rxd_top
  export DESIGN_NICKNAME  = top
  export CORE_UTILIZATION = 40
else ifeq ($(PNR_DESIGN),factor)
  export DESIGN_NAME      = ino_factor_engine
  export DESIGN_NICKNAME  = factor
  export CORE_UTILIZATION = 40
else
  $(error PNR_DESIGN must be top or factor, not '$(PNR_DESIGN)')
endif

ifeq ($(strip $(PNR_NETLIST)),)
  $(error PNR_NETLIST must name the synthesized netlist)
endif

export PLATFORM            = asap7
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_DIR)/ino_pnr.sdc

# ============================================================================
# Corners
# ============================================================================
# Setup is closed at the slow corner and hold at the fast one. The macros
# have a typical Liberty view only, which both corners read.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# SRAM macros
# ============================================================================
# Every macro of the RAM wrapper's table, so that any build links
PNR_MACROS := fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 \
              fakeram7_256x34 fakeram7_256x32 fakeram7_128x64 \
              fakeram7_64x28 fakeram7_64x25 fakeram7_64x21

export ADDITIONAL_LEFS  = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# ============================================================================
# Floorplan and placement
# ============================================================================
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# ============================================================================
# Hooks
# ============================================================================
export PRE_FLOORPLAN_TCL     = $(PNR_DIR)/floorplan_pre.tcl
export POST_FLOORPLAN_TCL    = $(PNR_DIR)/floorplan_post.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/figures.tcl
