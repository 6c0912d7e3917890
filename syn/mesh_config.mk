# ============================================================================
# mesh_config.mk : mesh router layout settings, ASAP7 at two corners
# ============================================================================

PB_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PB_ROOT    := $(abspath $(PB_SYN_DIR)/..)

# ============================================================================
# Design
# ============================================================================
export DESIGN_NAME         = pb_mesh_router
export DESIGN_NICKNAME     = pb_mesh_router
export PLATFORM            = asap7

export SYNTH_NETLIST_FILES = $(PB_ROOT)/build/synth-mesh/pb_mesh_router.v
export SDC_FILE            = $(PB_SYN_DIR)/pb_mesh_router.sdc

# ============================================================================
# Macros and corners
# ============================================================================
PB_MACROS = fakeram7_2048x39

export ADDITIONAL_LEFS = $(foreach macro,$(PB_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PB_MACROS),$(LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# The macro has one Liberty view, which serves at both corners.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Floorplan
# ============================================================================
export DIE_AREA            = 0 0 190 200
export CORE_AREA           = 5 5 185 195
export MACRO_PLACE_HALO    = 2 2
export MACRO_PLACEMENT_TCL = $(PB_SYN_DIR)/pnr_mesh_macros.tcl
export PLACE_DENSITY       = 0.60

# ============================================================================
# Hooks
# ============================================================================
export PRE_CTS_TCL           = $(PB_SYN_DIR)/pnr_reset.tcl
export POST_FINAL_REPORT_TCL = $(PB_SYN_DIR)/pnr_figures.tcl
