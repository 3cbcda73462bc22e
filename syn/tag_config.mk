syn_dir := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
project_dir := $(abspath $(syn_dir)/..)

export DESIGN_NAME = rjec_tag_top
export DESIGN_NICKNAME = rjec_tag_top
export PLATFORM = asap7

# Netlist from the synthesis run of the layout target
export SYNTH_NETLIST_FILES ?= $(project_dir)/build/pnr-tag/synth/rjec_tag_top.v
export RJEC_SDC_FILE = $(syn_dir)/rjec_tag.sdc
export SDC_FILE = $(RJEC_SDC_FILE)

# The constraints source their shared timing figures from here.
export RJEC_SYN_DIR = $(syn_dir)

# Release line macro
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

# The macro has no GDS in the platform, so the merge leaves it empty.
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# Timing repair
export HOLD_SLACK_MARGIN = 20

# Port and reset constraints for the clock tree
export PRE_CTS_TCL = $(syn_dir)/cts_constraints.tcl
