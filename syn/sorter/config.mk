# =============================================================================
# config.mk : layout of the coincidence sorter
# =============================================================================
# SORTER_NETLIST and SORTER_ROOT come from the make include that calls the
# flow. The reset hook is the kernel's, and the sign-off hook adds routing
# and port delay checks to the kernel's reports.

SORTER_CONFIG_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
SORTER_HOOKS      := $(SORTER_CONFIG_DIR)../pnr

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM            = asap7
export DESIGN_NAME         = ao_sorter
export DESIGN_NICKNAME     = ao_sorter_pnr
export SYNTH_NETLIST_FILES = $(SORTER_NETLIST)
export SDC_FILE            = $(SORTER_ROOT)/syn/sorter/ao_sorter.sdc

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES)

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
# About 12,800 um2 of cells from the joined unit netlists, with room for the
# clock tree, the hold buffers and repair.
export DIE_AREA            = 0 0 170 170
export CORE_AREA           = 5 5 165 165
export PLACE_DENSITY       = 0.60

# -----------------------------------------------------------------------------
# Reset timing
# -----------------------------------------------------------------------------
export PRE_FLOORPLAN_TCL                = $(SORTER_HOOKS)/reset_untimed.tcl
export PRE_GLOBAL_PLACE_TCL             = $(SORTER_HOOKS)/reset_untimed.tcl
export PRE_RESIZE_TCL                   = $(SORTER_HOOKS)/reset_untimed.tcl
export PRE_DETAIL_PLACE_TCL             = $(SORTER_HOOKS)/reset_untimed.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(SORTER_HOOKS)/reset_untimed.tcl

# -----------------------------------------------------------------------------
# Sign-off
# -----------------------------------------------------------------------------
# IR drop analysis is left out because it is not part of sign-off here.
export PWR_NETS_VOLTAGES     =
export GND_NETS_VOLTAGES     =
export POST_FINAL_REPORT_TCL = $(SORTER_CONFIG_DIR)../pnr/signoff.tcl
