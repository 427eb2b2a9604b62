# UNIT
# UNIT and UNIT_NETLIST come from the make call, so one file serves every unit.
export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export SDC_FILE = $(dir $(DESIGN_CONFIG))constraints.sdc

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
# The tag-table, data-buffer and tracker payload RAMs have no layout of their
# own in the platform, so their GDS cells are left empty.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_128x64.lef \
	$(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macro_place.tcl
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# PINS
# Most units are bounded by their pins, not their cells, so pins take every
# track on two layers each way to keep the die small.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# TIMING REPAIR
export TNS_END_PERCENT = 100

# Hold is repaired with 20 ps to spare, because the routed parasitics of the
# data buffer took back up to 9 ps of what the repair after global route gave.
export HOLD_SLACK_MARGIN = 20
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))hold_repair.tcl

# REPORTS
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))final_report.tcl
