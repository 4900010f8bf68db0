# One layout run of one unit. DESIGN_NAME, DESIGN_NICKNAME, SYNTH_NETLIST_FILES and
# CORE_UTILIZATION come from the command line, from the row of the run in runs.txt.
LAYOUT_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
ASAP7_DIR := $(FLOW_HOME)/platforms/asap7

export PLATFORM = asap7
export SDC_FILE = $(abspath $(LAYOUT_DIR)/../csh_gnss.sdc)

# every macro of the RAM wrappers, whichever the unit uses
export ADDITIONAL_LEFS = $(sort $(wildcard $(ASAP7_DIR)/lef/fakeram7_*.lef $(ASAP7_DIR)/lef/fakeregfile_*.lef))
export ADDITIONAL_LIBS = $(sort $(wildcard $(ASAP7_DIR)/lib/NLDM/fakeram7_*.lib $(ASAP7_DIR)/lib/NLDM/fakeregfile_*.lib))
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
export POST_MACRO_PLACE_TCL = $(abspath $(LAYOUT_DIR)/macro_pins.tcl)

# built and repaired at the slow corner, and signed off at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION ?= 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# slack and wiring of the routed unit at each corner and clock
export POST_FINAL_REPORT_TCL = $(abspath $(LAYOUT_DIR)/checks.tcl)
