export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SOURCE_DIR)/svl_pnr.sdc

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# REGISTER FILE MACROS
# The macros have one Liberty view, which serves both corners.
PNR_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON ?= 0.15

# PINS
# Pins go one track apart instead of two, because the wide ports of most
# units would otherwise set the die size.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# A block with more ports than the edge of its die holds is given a lower
# utilization, which sets the die edge from the port count and the pin pitch.
export PRE_FLOORPLAN_TCL = $(PNR_SOURCE_DIR)/pin_floorplan.tcl
export PNR_PIN_LAYERS = $(IO_PLACER_H) $(IO_PLACER_V)

# TIMING REPAIR
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN ?= 5
export SETUP_SLACK_MARGIN ?= 0
export POST_CTS_TCL = $(PNR_SOURCE_DIR)/hold_repair.tcl

# SIGN-OFF REPORT
export POST_FINAL_REPORT_TCL = $(PNR_SOURCE_DIR)/signoff.tcl
