# =============================================================================
# config.mk : layout of the recon and sens builds at the pnr size
# =============================================================================
# PNR_TOP, PNR_NETLIST and PNR_ROOT come from the make include that calls the
# flow.

PNR_CONFIG_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM            = asap7
export DESIGN_NAME         = $(PNR_TOP)
export DESIGN_NICKNAME     = $(PNR_TOP)_pnr
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_ROOT)/syn/ao_recon.sdc

# -----------------------------------------------------------------------------
# Register-file macros and corners
# -----------------------------------------------------------------------------
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY     = fake.*

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
# 79,000 um2 of cells and 30,600 um2 of macros give about half the core to
# cells before repair.
export DIE_AREA            = 0 0 470 470
export CORE_AREA           = 5 5 465 465
export MACRO_PLACE_HALO    = 2 2
export MACRO_PLACEMENT_TCL = $(PNR_CONFIG_DIR)macro_place.tcl
export PLACE_DENSITY       = 0.60

# -----------------------------------------------------------------------------
# Reset timing
# -----------------------------------------------------------------------------
export PRE_FLOORPLAN_TCL                = $(PNR_CONFIG_DIR)reset_untimed.tcl
export PRE_GLOBAL_PLACE_TCL             = $(PNR_CONFIG_DIR)reset_untimed.tcl
export PRE_RESIZE_TCL                   = $(PNR_CONFIG_DIR)reset_untimed.tcl
export PRE_DETAIL_PLACE_TCL             = $(PNR_CONFIG_DIR)reset_untimed.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(PNR_CONFIG_DIR)reset_untimed.tcl

# -----------------------------------------------------------------------------
# Sign-off
# -----------------------------------------------------------------------------
# IR drop analysis is left out because it is not part of sign-off here.
export PWR_NETS_VOLTAGES   =
export GND_NETS_VOLTAGES   =
export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)signoff.tcl
