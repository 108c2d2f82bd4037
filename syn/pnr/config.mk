# ============================================================================
# config.mk : layout settings shared by every unit
# ============================================================================

PNR_DIR     := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
# The caller names the unit and its synthesized netlist, so one file serves
# the port slice and the buffer and queue slice alike.
export PLATFORM            = asap7
export DESIGN_NAME         = $(PNR_UNIT)
export DESIGN_NICKNAME     = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES       = $(PNR_NETLIST)
export SDC_FILE            = $(abspath $(PNR_DIR)/../gsw.sdc)

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------
PNR_MACROS                 = fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_256x32 \
                             fakeram7_128x64 fakeram_512x8

export ADDITIONAL_LEFS     = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS     = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY     = fake.*

# The header store keeps the platform's halo of 10 um. With 2 um the placer
# abuts its macros at their clock pin corners, which leaves no row for the
# leaf buffer there, and the late clock of those macros breaks hold from the
# write ports at BC.
PNR_WIDE_HALO_UNITS        = gsw_hdr_store
export MACRO_PLACE_HALO    = $(if $(filter $(PNR_UNIT),$(PNR_WIDE_HALO_UNITS)),10 10,2 2)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
# Units built around macros get a looser core, because the macros and their
# halos leave narrow channels for the standard cells between them.
PNR_MACRO_UNITS            = gsw_buf_banks gsw_buf_link gsw_hdr_store gsw_buf_acct gsw_dl_tx \
                             gsw_int_drain

export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export CORE_UTILIZATION    = $(if $(filter gsw_hdr_store,$(PNR_UNIT)),25,$(if $(filter $(PNR_UNIT),$(PNR_MACRO_UNITS)),30,45))
export PLACE_DENSITY       = 0.60

# The queue and scheduler units have more port bits than the edge of a core
# sized by their cells holds at the default pin spacing, so pins are placed
# on every track.
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------
export TNS_END_PERCENT       = 100

export PRE_CTS_TCL           = $(PNR_DIR)/reset_timing.tcl
export PRE_GLOBAL_ROUTE_TCL  = $(PNR_DIR)/corner_modes.tcl
export PRE_DETAIL_ROUTE_TCL  = $(PNR_DIR)/corner_modes.tcl
export POST_DETAIL_ROUTE_TCL = $(PNR_DIR)/route_hold.tcl
export PRE_FINAL_REPORT_TCL  = $(PNR_DIR)/corner_modes.tcl

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/figures.tcl
