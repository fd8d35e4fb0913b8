# Layout of the port or one of its units on ASAP7, from the synthesized netlist

SYN_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SYN_BUILD ?= $(abspath $(SYN_HOME)/../build/syn)

export PLATFORM = asap7
export DESIGN_NAME ?= omp_tsn_port
export DESIGN_NICKNAME = $(DESIGN_NAME)

export SYNTH_NETLIST_FILES = $(SYN_BUILD)/$(DESIGN_NAME)/$(DESIGN_NAME).v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(SYN_HOME)/omp_tsn_port.sdc

# RAM macros
MACROS = fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# Each 2048x39 RAM takes a column of about 40 um with its channel. The
# columns stand in two bands, along the bottom and top edges, and each band
# has room for half of them at this utilization.
export CORE_UTILIZATION = 30
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(SYN_HOME)/macro_place.tcl

# Pins on the left and right edges only, so that no port wire has to cross
# the macro bands along the top and bottom edges
export PLACE_PINS_ARGS = -exclude top:* -exclude bottom:*

# Hold repair
# The repair pads ends that already meet hold by a few ps. On the time bus
# inputs, which arrive 80% into the cycle, that padding ate the setup share,
# so the repair stops at a hold slack just under 0 instead.
export HOLD_SLACK_MARGIN = -1

# Routing
export POST_DETAIL_ROUTE_TCL = $(SYN_HOME)/route_again.tcl

# Reset timing
# The constraints leave the asynchronous pins untimed until placement has
# buffered the reset tree. This hook times them from clock tree synthesis on,
# and later steps inherit the constraints that it leaves.
export PRE_CTS_TCL = $(SYN_HOME)/reset_timing.tcl
