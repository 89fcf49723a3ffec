# =============================================================================
# config.mk
# Layout settings of one unit on ASAP7
# =============================================================================

# PNR_UNIT, PNR_NETLIST, PNR_SDC and PNR_DIE_SIDE are given by syn/pnr.mk.
LAYOUT_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM            = asap7
export DESIGN_NAME         = $(PNR_UNIT)
export DESIGN_NICKNAME     = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES       = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_SDC)

# A unit synthesized in parts keeps them as modules through layout (PNR_HIERARCHICAL).
export OPENROAD_HIERARCHICAL = $(or $(PNR_HIERARCHICAL),0)

# =============================================================================
# Corners
# =============================================================================

export CORNER  = WC
export CORNERS = WC BC

export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# =============================================================================
# RAM macros
# =============================================================================

PNR_MACROS = fakeram_256x64

export ADDITIONAL_LEFS  = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# =============================================================================
# Floorplan and placement
# =============================================================================

export DIE_AREA         = 0 0 $(PNR_DIE_SIDE) $(PNR_DIE_SIDE)
export CORE_AREA        = 2 2 $(shell echo $$(($(PNR_DIE_SIDE) - 2))) $(shell echo $$(($(PNR_DIE_SIDE) - 2)))
export PLACE_DENSITY   ?= 0.60
export PLACE_PINS_ARGS  = -min_distance 1 -min_distance_in_tracks

# =============================================================================
# Hooks
# =============================================================================

# Reset inputs get their port delays only once placement has buffered them.
export PRE_CTS_TCL           = $(abspath $(LAYOUT_DIR)reset_delays.tcl)
export POST_CTS_TCL          = $(abspath $(LAYOUT_DIR)hold_repair.tcl)
export POST_FINAL_REPORT_TCL = $(abspath $(LAYOUT_DIR)unit_report.tcl)
