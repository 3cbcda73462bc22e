syn_dir := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
project_dir := $(abspath $(syn_dir)/..)

export DESIGN_NAME = rjec_puw_top
export DESIGN_NICKNAME = rjec_puw_top
export PLATFORM = asap7

# Netlist from the synthesis run of the layout target
export SYNTH_NETLIST_FILES ?= $(project_dir)/build/pnr-puw/synth/rjec_puw_top.v
export RJEC_SDC_FILE = $(syn_dir)/rjec_puw.sdc
export SDC_FILE = $(RJEC_SDC_FILE)

# The constraints source their shared timing figures from here.
export RJEC_SYN_DIR = $(syn_dir)

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# Floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Timing repair
export HOLD_SLACK_MARGIN = 20

# Port and reset constraints for the clock tree
export PRE_CTS_TCL = $(syn_dir)/cts_constraints.tcl
