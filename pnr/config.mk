# Layout of one unit of the block on ASAP7, shared by every unit
#
# The unit, its netlist and the work folder come from the make call:
# DESIGN_NAME, SYNTH_NETLIST_FILES and WORK_HOME.

PNR_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(PNR_DIR)/../syn/tro_unit.sdc

# The netlist comes from synthesis, so the flow's own reader only copies it
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)

# Memory macros that the RAM wrappers tile
PNR_MACROS := fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_2048x39 \
  fakeram7_256x32 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for setup, fast corner for hold, both timed at every step
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Each corner is timed in a mode of its own, so that the port clock follows
# that corner's clock tree alone (corner_modes.tcl). The script runs where the
# platform's own script would, and sources that one first, so it overrides
# the platform's setting.
override export PLATFORM_TCL = $(PNR_DIR)/corner_modes.tcl

# Floorplan. Units with many port bits or macros need a lower utilization,
# which the make call may give.
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# Repair aims a little past zero, because the final timing uses extracted
# wires where the repairs saw estimates
export SETUP_SLACK_MARGIN = 10
export HOLD_SLACK_MARGIN = 10

# The reset is left out of timing until the clock tree, see time_reset.tcl
export PRE_CTS_TCL = $(PNR_DIR)/time_reset.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/unit_figures.tcl
