# Tool commands for the Makefile. Only this folder names the tools.

# Simulator: compiles and runs in one call, exits non-zero on $error,
# $fatal or a failed assertion
SIM ?= poppy sim
SIM_FLAGS ?= --timescale 1ns/1ps --threads 1
# $(call sim_cmd,FILELISTS,TOP,SEED,EXTRA)
sim_cmd = $(SIM) $(SIM_FLAGS) $(foreach f,$(1),-f $(f)) --top $(2) --seed $(3) $(4)

# Structural check of the whole design by the synthesis tool, with the
# macro models read as trusted cells
ELAB_CMD = gatesyn lint --top omp_tsn_port --rules chip --no-latches \
  $(foreach f,$(shell cat $(MACRO_F)),--ours $(f)) -f $(RTL_F)

# Synthesis and layout rules
include tools/synth.mk

# The time synchronization core's testbenches give each core its own clock
# period in femtoseconds
TS_SIM_FLAGS ?= --timescale 1ns/1fs --threads 1
ts_sim_cmd = $(SIM) $(TS_SIM_FLAGS) $(foreach f,$(1),-f $(f)) --top $(2) --seed $(3) $(4)

# The same check of the time synchronization core
ELAB_TS_CMD = gatesyn lint --top omp_tsync --rules chip --no-latches -f $(TS_RTL_F)
