# ============================================================================
# config.mk : pb_core layout settings, ASAP7 at two corners
# ============================================================================

PB_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PB_ROOT    := $(abspath $(PB_SYN_DIR)/..)

# ============================================================================
# Design
# ============================================================================
export DESIGN_NAME         = pb_core
export DESIGN_NICKNAME     = pb_core
export PLATFORM            = asap7

export SYNTH_NETLIST_FILES = $(PB_ROOT)/build/synth/pb_core.v
export SDC_FILE            = $(PB_SYN_DIR)/pb_core.sdc

# ============================================================================
# Macros and corners
# ============================================================================
PB_MACROS = fakeram7_2048x39 fakeregfile_128x64 fakeram_256x128

export ADDITIONAL_LEFS = $(foreach macro,$(PB_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PB_MACROS),$(LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# The macros have one Liberty view each, which serves at both corners.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Floorplan
# ============================================================================
export DIE_AREA            = 0 0 600 400
export CORE_AREA           = 5 5 595 395
export MACRO_PLACE_HALO    = 2 2
export MACRO_PLACEMENT_TCL = $(PB_SYN_DIR)/pnr_macros.tcl
export PLACE_DENSITY       = 0.60

# ============================================================================
# Hooks
# ============================================================================
export PRE_CTS_TCL           = $(PB_SYN_DIR)/pnr_reset.tcl
export POST_FINAL_REPORT_TCL = $(PB_SYN_DIR)/pnr_figures.tcl
