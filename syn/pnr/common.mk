PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7

# the netlist comes from the project's own synthesis, named on the command line
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)

# setup is closed at the slow corner, hold is checked at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# memory macros of the RAM wrapper, with the LEF copies of macro_lef.py in PNR_MACRO_LEF_DIR
export ADDITIONAL_LEFS = $(foreach macro,$(UNIT_MACROS),$(PNR_MACRO_LEF_DIR)/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(UNIT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# The reset input is given its port delays only once the cells are placed, because its net has
# no buffers before then and would show as a setup path of thousands of loads.
export PRE_RESIZE_TCL = $(PNR_DIR)/reset_delay.tcl
export PRE_DETAIL_PLACE_TCL = $(PNR_DIR)/reset_delay.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(PNR_DIR)/reset_delay.tcl
export PRE_CTS_TCL = $(PNR_DIR)/reset_delay.tcl

# layout figures after the final extraction
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/figures_report.tcl
