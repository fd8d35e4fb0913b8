# Layout of the time synchronization core on ASAP7, from the synthesized netlist

SYN_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
TS_SYN_BUILD ?= $(abspath $(SYN_HOME)/../build/synth_tsync)

export PLATFORM = asap7
export DESIGN_NAME ?= omp_tsync
export DESIGN_NICKNAME = $(DESIGN_NAME)

export SYNTH_NETLIST_FILES = $(TS_SYN_BUILD)/$(DESIGN_NAME)/$(DESIGN_NAME).v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(SYN_HOME)/omp_tsync.sdc

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# Floorplan
# No macros. A quarter of the cells are flops, whose clock and reset trees
# take room after placement, so we leave the rows half empty.
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.58

# Routing
export POST_DETAIL_ROUTE_TCL = $(SYN_HOME)/route_again.tcl

# Reset timing, as for the port
export PRE_CTS_TCL = $(SYN_HOME)/reset_timing.tcl
