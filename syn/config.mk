# Layout of one unit, the same for every unit
# The caller gives DESIGN_NAME and WORK_HOME, and the unit's netlist lies in WORK_HOME.

PNR_CONFIG_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SYNTH_NETLIST_FILES = $(WORK_HOME)/$(DESIGN_NAME).v
export SDC_FILE = $(PNR_CONFIG_DIR)jc_unit.sdc

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Memory macros of the RAM wrapper
PNR_MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 \
  fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Spread register-file macros so that the router can leave their pins
export POST_MACRO_PLACE_TCL = $(PNR_CONFIG_DIR)pnr_macros.tcl

# Floorplan and placement
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55

# Repair hold with 10 ps to spare, because routing moved some fast-corner paths by 1 to 2 ps
export HOLD_SLACK_MARGIN = 10

# Reroute the nets of any router violation left after detailed routing
export POST_DETAIL_ROUTE_TCL = $(PNR_CONFIG_DIR)pnr_drc_repair.tcl

# Time the reset from the clock tree on, and write the sign-off figures
export PRE_CTS_TCL = $(PNR_CONFIG_DIR)pnr_reset.tcl
export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)pnr_report.tcl
