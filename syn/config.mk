syn_dir := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7

# The layout is made unit by unit; make pnr names the unit and the netlist.
export DESIGN_NAME ?= btw_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SDC_FILE = $(syn_dir)btw_top.sdc

# macros that the RAM wrappers may place
btw_macros = fakeram7_2048x39 fakeram7_256x256 fakeram7_128x64 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(btw_macros),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(btw_macros),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# slow corner for the steps, both corners for the reports
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# room beside the macro pins for the wires that leave them, and no M4 beside
# the register file pins
export MACRO_PLACE_HALO = 10 10
export POST_FLOORPLAN_TCL = $(syn_dir)macro_obstruction.tcl

# every failing end is repaired, not only the worst tenth
export TNS_END_PERCENT = 100

export POST_FINAL_REPORT_TCL = $(syn_dir)signoff_report.tcl
