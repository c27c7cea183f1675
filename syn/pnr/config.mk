# Layout of the whole slice on ASAP7 from the synthesized netlist

PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PROJECT_DIR := $(abspath $(PNR_DIR)/../..)

export DESIGN_NAME = fel_l2
export DESIGN_NICKNAME = fel_l2
export PLATFORM = asap7

export SDC_FILE = $(PROJECT_DIR)/syn/fel_l2.sdc
# The flow drops SDC_FILE after synthesis, and the port clock hooks read the constraints' latency
export PORT_TIMING_SDC = $(SDC_FILE)
export SYNTH_NETLIST_FILES ?= $(PROJECT_DIR)/build/pnr/synth/fel_l2.v

# Tag, directory and data arrays
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(PNR_DIR)/macro_place.tcl

# Slow corner for the flow, both corners for timing
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 55
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55

# Hooks
export PRE_FLOORPLAN_TCL = $(PNR_DIR)/reset_untimed.tcl
export POST_FLOORPLAN_TCL = $(PNR_DIR)/reset_timed.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/signoff_report.tcl
export PRE_CTS_TCL = $(PNR_DIR)/port_hold_margin.tcl
export POST_CTS_TCL = $(PNR_DIR)/port_clock_follow.tcl
export POST_GLOBAL_ROUTE_TCL = $(PNR_DIR)/port_hold_margin_end.tcl

# Timing repair aims 20 ps past zero after the clock tree and global routing, because detailed
# routing and extraction took up to about 10 ps more from the register paths of earlier layouts
export SETUP_SLACK_MARGIN = 20
