# Synthesis (gatesyn), layout (laypnr under OpenROAD-flow-scripts), gate-level
# simulation (Poppy) and equivalence (eqcheck)

SYN_BUILD   = $(BUILD)/syn
SYNTH_TOP  ?= omp_tsn_port
SYNTH_SDC   = syn/omp_tsn_port.sdc
PNR_TOP    ?= omp_tsn_port
PNR_THREADS ?= 2
export FLOW_HOME ?= /opt/orfs/flow
LAYPNR     ?= $(shell command -v laypnr)
ASAP7      = $(FLOW_HOME)/platforms/asap7

# Included ahead of the Makefile's rules, so hand the default goal back
synth_saved_goal := $(.DEFAULT_GOAL)

.PHONY: synth pnr gls reset-x equiv equiv-rtl equiv-synth equiv-routed equiv-units
synth: synth-$(SYNTH_TOP)

synth_run = mkdir -p $(SYN_BUILD)/$(1) && \
  gatesyn tools/synth.tcl $(1) $(RTL_F) $(MACRO_F) $(SYNTH_SDC) $(SYN_BUILD)/$(1) \
  > $(SYN_BUILD)/$(1)/synth.log 2>&1 || (tail -n 20 $(SYN_BUILD)/$(1)/synth.log; exit 1)

synth-%: | $(BUILD)
	$(call synth_run,$*)
	@grep "FLOW-040" $(SYN_BUILD)/$*/synth.log
	@cat $(SYN_BUILD)/$*/summary.txt

# The time synchronization core has no macros, so its macro list is empty.
# TS_SYNTH_TOP and TS_SYNTH_F can name a wrapper that sets another CFG.
# TS_SYNTH_WRAP_F lists a wrapper's own files, which are read after
# TS_SYNTH_F, and synth-tsync-eight takes the core at eight ports that way.
TS_SYN_BUILD    = $(BUILD)/synth_tsync
TS_SYNTH_TOP   ?= omp_tsync
TS_SYNTH_F     ?= $(TS_RTL_F)
TS_SYNTH_WRAP_F ?=
TS_SYNTH_SDC    = syn/omp_tsync.sdc
TS_REPORTS      = results cells memories estimate paths ends design_rules summary

.PHONY: synth-tsync synth-tsync-eight
synth-tsync: | $(BUILD)
	@dir=$(TS_SYN_BUILD)/$(TS_SYNTH_TOP); rm -rf $$dir; mkdir -p $$dir; rc=0; \
	cat $(TS_SYNTH_F) $(TS_SYNTH_WRAP_F) > $$dir/files.f; start=$$(date +%s); \
	gatesyn tools/synth.tcl $(TS_SYNTH_TOP) $$dir/files.f /dev/null $(TS_SYNTH_SDC) $$dir \
	  > $$dir/synth.log 2>&1 || { tail -n 20 $$dir/synth.log; rc=1; }; \
	echo "$$(( $$(date +%s) - start )) s" > $$dir/time.txt; \
	grep "FLOW-040" $$dir/synth.log || rc=1; \
	for report in $(TS_REPORTS); do \
	  test -s $$dir/$$report.txt || { echo "missing report $$dir/$$report.txt"; rc=1; }; done; \
	for line in "standard cells" "worst setup slack"; do \
	  grep "^$$line " $$dir/summary.txt 2>/dev/null || { echo "no $$line in the summary"; rc=1; }; done; \
	echo "registers $$(awk '$$1 == "registers" {print $$2}' $$dir/results.txt), run time $$(cat $$dir/time.txt)"; \
	exit $$rc

synth-tsync-eight:
	$(MAKE) --no-print-directory synth-tsync TS_SYNTH_TOP=omp_tsync_eight_ports \
	  TS_SYNTH_WRAP_F=syn/omp_tsync_eight_ports.f

# The netlist of the whole port as a file, for the gate-level runs
SYNTH_NETLIST = $(SYN_BUILD)/$(SYNTH_TOP)/$(SYNTH_TOP).v

$(SYNTH_NETLIST): $(shell cat $(RTL_F)) $(RTL_F) $(MACRO_F) $(SYNTH_SDC) tools/synth.tcl | $(BUILD)
	$(call synth_run,$(SYNTH_TOP))

# The flow takes the netlist as it stands. Its own synthesis step is skipped
# with -o, and every stage is run anew.
PNR_WORK    = $(abspath $(SYN_BUILD))/pnr
PNR_RESULTS = $(PNR_WORK)/results/asap7/$(PNR_TOP)/base
PNR_REPORTS = $(PNR_WORK)/reports/asap7/$(PNR_TOP)/base
PNR_LOGS    = $(PNR_WORK)/logs/asap7/$(PNR_TOP)/base

PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  DESIGN_NAME=$(PNR_TOP) WORK_HOME=$(PNR_WORK) FLOW_HOME=$(FLOW_HOME) \
  SYN_BUILD=$(abspath $(SYN_BUILD)) OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_THREADS)

pnr: synth-$(PNR_TOP)
	rm -rf $(PNR_RESULTS) $(PNR_REPORTS) $(PNR_LOGS) $(PNR_WORK)/objects/asap7/$(PNR_TOP)
	mkdir -p $(PNR_RESULTS)
	cp $(SYN_BUILD)/$(PNR_TOP)/$(PNR_TOP).v $(PNR_RESULTS)/1_2_yosys.v
	cp $(SYNTH_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	$(PNR_FLOW) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc finish \
	  > $(PNR_WORK)/$(PNR_TOP).log 2>&1 || (tail -n 30 $(PNR_WORK)/$(PNR_TOP).log; exit 1)
	$(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/signoff.tcl) > $(PNR_WORK)/$(PNR_TOP).signoff.log 2>&1
	@cat $(PNR_REPORTS)/signoff.txt
	@grep -q "^result pass" $(PNR_REPORTS)/signoff.txt

# Layout of the time synchronization core, with its own settings in
# syn/config_tsync.mk and the port's hooks and sign-off script. The core is
# laid out whole at its default four ports.
TS_PNR_THREADS ?= 3
TS_PNR_WORK     = $(abspath $(BUILD))/pnr_tsync
TS_PNR_RESULTS  = $(TS_PNR_WORK)/results/asap7/$(TS_SYNTH_TOP)/base
TS_PNR_REPORTS  = $(TS_PNR_WORK)/reports/asap7/$(TS_SYNTH_TOP)/base
TS_PNR_LOGS     = $(TS_PNR_WORK)/logs/asap7/$(TS_SYNTH_TOP)/base

TS_PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config_tsync.mk) \
  DESIGN_NAME=$(TS_SYNTH_TOP) WORK_HOME=$(TS_PNR_WORK) FLOW_HOME=$(FLOW_HOME) \
  TS_SYN_BUILD=$(abspath $(TS_SYN_BUILD)) OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(TS_PNR_THREADS)

.PHONY: pnr-tsync
pnr-tsync: synth-tsync
	rm -rf $(TS_PNR_RESULTS) $(TS_PNR_REPORTS) $(TS_PNR_LOGS) $(TS_PNR_WORK)/objects/asap7/$(TS_SYNTH_TOP)
	mkdir -p $(TS_PNR_RESULTS)
	cp $(TS_SYN_BUILD)/$(TS_SYNTH_TOP)/$(TS_SYNTH_TOP).v $(TS_PNR_RESULTS)/1_2_yosys.v
	cp $(TS_SYNTH_SDC) $(TS_PNR_RESULTS)/1_2_yosys.sdc
	@start=$$(date +%s); \
	$(TS_PNR_FLOW) -o $(TS_PNR_RESULTS)/1_2_yosys.v -o $(TS_PNR_RESULTS)/1_2_yosys.sdc finish \
	  > $(TS_PNR_WORK)/$(TS_SYNTH_TOP).log 2>&1; rc=$$?; \
	echo "$$(( $$(date +%s) - start )) s" > $(TS_PNR_WORK)/$(TS_SYNTH_TOP).time.txt; \
	if [ $$rc -ne 0 ]; then tail -n 30 $(TS_PNR_WORK)/$(TS_SYNTH_TOP).log; exit 1; fi
	$(TS_PNR_FLOW) run RUN_SCRIPT=$(abspath syn/signoff.tcl) > $(TS_PNR_WORK)/$(TS_SYNTH_TOP).signoff.log 2>&1
	@cat $(TS_PNR_REPORTS)/signoff.txt
	@echo "layout run time $$(cat $(TS_PNR_WORK)/$(TS_SYNTH_TOP).time.txt)"
	@grep -q "^result pass" $(TS_PNR_REPORTS)/signoff.txt

# Gate-level simulation of the synthesized port with the kit's cell models,
# zero delay. The testbench's probes and binds into the RTL hierarchy
# (GLS_TB_DROP) are left out.
# The whole-port test sends frames both ways with the gate list, preemption
# and the classifier on, and reads nothing inside the design.
GLS_BUILD = $(BUILD)/gls
GLS_TESTS ?= sys_all_10g
GLS_ARGS ?=
GLS_TB_DROP = +define+OMP_CLS_PROBE +define+OMP_GATE_PROBE dv/formal/% dv/tb/omp_cover%
GLS_CELLS = $(wildcard $(ASAP7)/verilog/stdcell/*RVT*.v) $(ASAP7)/verilog/stdcell/empty.v
GLS_FLAGS = -nospecify rtl/common/omp_pkg.sv $(SYNTH_NETLIST) $(GLS_CELLS)
gls_sim = $(SIM) $(SIM_FLAGS) $(GLS_FLAGS) -f $(MACRO_F) $(1)

gls: $(addprefix gls-,$(GLS_TESTS))

gls-%: $(SYNTH_NETLIST)
	@mkdir -p $(GLS_BUILD)/$*
	printf '%s\n' $(filter-out $(GLS_TB_DROP),$(shell cat $(TB_F))) > $(GLS_BUILD)/$*/tb_files.f
	@line="$$($(call top_line,$*))"; dir=$(GLS_BUILD)/$*; \
	test -n "$$line" || { echo "no test $* in $(TOP_LISTS)"; exit 1; }; \
	seed=$$(echo "$$line" | awk '{print $$2}'); \
	plusargs=$$(echo "$$line" | awk '{for (i = 3; i <= NF; i++) printf "%s ", $$i}'); \
	$(PYTHON) dv/scripts/gen_frames.py --seed $$seed --out $$dir/frames > $$dir/frames.log 2>&1 || exit 1; \
	echo "gate-level $* seed $$seed $(GLS_ARGS) $$plusargs"; \
	start=$$(date +%s); \
	$(call gls_sim,-f $$dir/tb_files.f --top tb_top --seed $$seed \
	  +TEST=$* +FRAMES=$$dir/frames +LOGDIR=$$dir $(GLS_ARGS) $$plusargs) > $$dir/sim.log 2>&1; \
	rc=$$?; echo "$$(( $$(date +%s) - start )) s" > $$dir/time.txt; \
	if [ $$rc -eq 0 ] && grep -q "^TEST PASSED" $$dir/sim.log \
	   && $(PYTHON) dv/scripts/check_capture.py --dir $$dir > $$dir/capture.log 2>&1; then \
	  echo "PASS gate-level $* ($$(cat $$dir/time.txt))"; \
	else echo "FAIL gate-level $* ($$dir/sim.log)"; tail -n 20 $$dir/sim.log; exit 1; fi

# Reset from unknown state: every flop and RAM of the netlist starts unknown.
# The flop probes are written from the netlist, whose flops are all of the
# kit's DFF...HQN kinds.
reset-x: $(SYNTH_NETLIST)
	@mkdir -p $(GLS_BUILD)/reset_x
	awk -f dv/gls/flop_probes.awk $(SYNTH_NETLIST) > $(GLS_BUILD)/reset_x/reset_x_flops.svh
	$(call gls_sim,+incdir+$(GLS_BUILD)/reset_x dv/gls/tb_reset_x.sv --top tb_reset_x --seed 1 \
	  +FLOPS=$(GLS_BUILD)/reset_x/x_flops.txt) > $(GLS_BUILD)/reset_x/sim.log 2>&1 \
	  || (tail -n 20 $(GLS_BUILD)/reset_x/sim.log; exit 1)
	@grep "flops still unknown" $(GLS_BUILD)/reset_x/sim.log
	@grep -q "^TEST PASSED" $(GLS_BUILD)/reset_x/sim.log || (grep -m 10 "Error\|error" $(GLS_BUILD)/reset_x/sim.log; exit 1)
	@echo "PASS reset from unknown state"

# Equivalence of a netlist to the RTL (make equiv-rtl). The checker refuses
# inputs in its working folder and paths through links, so the inputs are
# copied one folder below. EQ_NETLIST is the routed netlist unless given.
#
# The defaults are set for the whole port. Its control rule is off because
# the synchronized reset comes from a flop of the reset synchronizer and
# clears almost every register, and the checker finds no partner of its own
# for that flop in the reference, so with the rule on it drops the stages and
# runs out of budget. controls: plain takes its place and makes the checker
# show that clocks run through buffers and clock gates alone and that every
# clear comes from rst_n or the synchronizer.
#
# EQ_RESET lists the reset inputs, each held low for the job's reset cycles.
EQ_WORK    = $(abspath $(BUILD))/equiv/$(PNR_TOP)
EQ_NETLIST ?= $(PNR_RESULTS)/6_final.v
EQ_STAGES  = $(SYN_BUILD)/$(PNR_TOP)/stages
EQ_RTL_F  ?= $(RTL_F)
EQ_MACRO_F ?= $(MACRO_F)
EQ_MACROS  = $(foreach model,$(shell cat $(EQ_MACRO_F)),$(ASAP7)/lib/NLDM/$(basename $(notdir $(model))).lib)
EQ_CELLS   = $(foreach kind,AO INVBUF OA SEQ SIMPLE,$(wildcard $(ASAP7)/lib/NLDM/asap7sc7p5t_$(kind)_RVT_SS_nldm_*.lib*))
EQ_RTL     = $(shell cat $(EQ_RTL_F))
EQ_CLOCK  ?= clk
EQ_RESET  ?= rst_n
EQ_WALL_S ?= 5400
EQ_THREADS ?= 3
EQ_KEYS   ?= control_rule=off controls=plain

eq_libs = rm -rf $(1) && mkdir -p $(1)/in/lib && \
  for lib in $(EQ_CELLS) $(EQ_MACROS); do \
    case $$lib in *.gz) gunzip -c $$lib > $(1)/in/lib/$$(basename $$lib .gz);; \
    *) cp $$lib $(1)/in/lib/;; esac; done

# Fills the template $(2) in the working folder $(1), then adds a line for
# each key=value of $(3)
eq_job = cd $(1) && libs=$$(ls in/lib/*.lib | sed "s/.*/'&'/" | paste -s -d, -) && \
  resets=$$(printf '%s: 0, ' $(EQ_RESET) | sed 's/, $$//') && \
  sed -e "s/@TOP@/$(PNR_TOP)/g" -e "s|@LIBS@|$$libs|" -e "s/@CLOCK@/$(EQ_CLOCK)/" \
    -e "s/@RESET@/$$resets/" -e "s/@WALL_S@/$(EQ_WALL_S)/" -e "s/@THREADS@/$(EQ_THREADS)/" \
    $(abspath $(2)) > job.yaml && \
  for key in $(3); do echo "$$key" | sed "s/=/: /" >> job.yaml; done

# Only exit 0 passes. Exit 2 (no answer, budget spent) fails as any other.
eq_run = cd $(1) && start=$$(date +%s) && \
  { eqcheck --config job.yaml > eqcheck.out 2>&1; echo $$? > exit_code; } ; \
  echo "$(2): exit $$(cat exit_code) after $$(( $$(date +%s) - start )) s," \
    "peak $$(grep -o '"peak_rss_mb":[0-9]*' report.json | cut -d: -f2) MB" | tee result.txt; \
  grep -h -o "Verdict: .*" eqcheck.out | tee -a result.txt; \
  test "$$(cat exit_code)" = 0

equiv-rtl:
	test -f $(EQ_NETLIST) && test -d $(EQ_STAGES)
	$(call eq_libs,$(EQ_WORK))
	cp $(EQ_NETLIST) $(EQ_WORK)/in/net.v
	cp -r $(EQ_STAGES) $(EQ_WORK)/in/stages
	gatesyn ref --top $(PNR_TOP) $$(for lib in $(EQ_WORK)/in/lib/*.lib; do printf -- "--lib %s " $$lib; done) \
	  -o $(EQ_WORK)/in/ref.v --findings $(EQ_WORK)/in/findings.txt $(EQ_RTL) > $(EQ_WORK)/ref.log 2>&1 \
	  || (tail -n 20 $(EQ_WORK)/ref.log; exit 1)
	@$(call eq_job,$(EQ_WORK),tools/equiv.yaml,$(EQ_KEYS)) && golden_x=free && \
	  if grep -q -E "^(x|undriven|full_case|parallel_case)\b" in/findings.txt; then golden_x=dont_care; fi && \
	  sed -i "s/@GOLDEN_X@/$$golden_x/" job.yaml && \
	  echo "golden_x: $$golden_x ($$(grep -c . in/findings.txt) findings in in/findings.txt)"
	$(call eq_run,$(EQ_WORK),$(PNR_TOP))

# The routed port is proved in two links (make equiv): the synthesized
# netlist against the RTL, then the routed netlist against the synthesized
# one that layout read. The direct job above passed in 385 s on the routed
# netlist of release 1.0, but a real difference makes it search without an
# answer until its budget ends, so the two links, which tell which step a difference
# comes from, are the sign-off. The second takes under a minute. The router keeps the registers one to
# one under their names, so the second link pairs them, with the control
# rule on. It takes the router's copy of the netlist only if it equals
# SYNTH_NETLIST, and equiv checks that this is the netlist that the first
# link proved.
EQ_SYNTH_WORK  = $(abspath $(BUILD))/equiv/$(PNR_TOP)_synth
EQ_ROUTED_WORK = $(abspath $(BUILD))/equiv/$(PNR_TOP)_routed
EQ_SYNTH_NETLIST ?= $(SYNTH_NETLIST)
EQ_ROUTED ?= $(PNR_RESULTS)/6_final.v

equiv:
	$(MAKE) --no-print-directory equiv-synth
	$(MAKE) --no-print-directory equiv-routed
	cmp $(EQ_SYNTH_WORK)/in/net.v $(EQ_ROUTED_WORK)/in/synth.v

equiv-synth:
	$(MAKE) --no-print-directory equiv-rtl EQ_NETLIST=$(EQ_SYNTH_NETLIST) EQ_WORK=$(EQ_SYNTH_WORK)

equiv-routed:
	test -f $(EQ_ROUTED)
	cmp $(EQ_SYNTH_NETLIST) $(dir $(EQ_ROUTED))1_2_yosys.v
	$(call eq_libs,$(EQ_ROUTED_WORK))
	cp $(EQ_SYNTH_NETLIST) $(EQ_ROUTED_WORK)/in/synth.v
	cp $(EQ_ROUTED) $(EQ_ROUTED_WORK)/in/routed.v
	@$(call eq_job,$(EQ_ROUTED_WORK),tools/equiv_routed.yaml,)
	$(call eq_run,$(EQ_ROUTED_WORK),$(PNR_TOP) routed)

# Unit by unit: each unit of the port is synthesized alone with its own
# stages and proved against its RTL (make -k -j3 equiv-units). This is weaker
# than a proof of the port's netlist, because neither the port's wiring nor
# the netlist that goes to layout is checked.
EQ_UNITS = omp_rst_sync omp_regs omp_gcl_engine omp_cfg_change omp_frer_gen omp_eq_mgr \
  omp_tx_sel omp_mm_tx omp_mm_rx omp_ing_parse omp_ing_cls omp_ing_buf

equiv-units: $(addprefix equiv-unit-,$(EQ_UNITS))

# A unit alone sees the port's input and output budgets at its inner ports,
# so its timing check may fail. Its netlist is proved all the same.
equiv-unit-%: | $(BUILD)
	rm -rf $(SYN_BUILD)/$*
	$(call synth_run,$*) || echo "$*: synthesis checks failed, see $(SYN_BUILD)/$*/synth.log"
	$(MAKE) --no-print-directory equiv-rtl PNR_TOP=$* EQ_NETLIST=$(SYN_BUILD)/$*/$*.v \
	  EQ_CLOCK=clk_i EQ_RESET=rst_ni EQ_KEYS= EQ_THREADS=2 EQ_WALL_S=1500

# Sign-off of the time synchronization core beyond layout, on the netlist
# that synth-tsync wrote and pnr-tsync read
TS_NETLIST = $(TS_SYN_BUILD)/$(TS_SYNTH_TOP)/$(TS_SYNTH_TOP).v

$(TS_NETLIST): $(shell cat $(TS_RTL_F)) $(TS_RTL_F) $(TS_SYNTH_SDC) tools/synth.tcl
	$(MAKE) --no-print-directory synth-tsync

# Equivalence in the port's two links, with both resets held. Each of the
# core's resets reaches its registers through a synchronizer flop with no
# clear of its own, which has no partner in the reference, so the control
# rule is off and controls: plain shows where every clear comes from, as in
# the port's job.
TS_EQ_VARS = PNR_TOP=$(TS_SYNTH_TOP) EQ_RTL_F=$(TS_RTL_F) EQ_MACRO_F=/dev/null \
  EQ_STAGES=$(TS_SYN_BUILD)/$(TS_SYNTH_TOP)/stages EQ_RESET="rst_n time_rst_n" \
  EQ_SYNTH_NETLIST=$(TS_NETLIST) EQ_ROUTED=$(TS_PNR_RESULTS)/6_final.v EQ_KEYS="control_rule=off controls=plain"

.PHONY: equiv-tsync equiv-tsync-synth equiv-tsync-routed gls-tsync reset-x-tsync
equiv-tsync:
	$(MAKE) --no-print-directory equiv $(TS_EQ_VARS)

equiv-tsync-synth:
	$(MAKE) --no-print-directory equiv-synth $(TS_EQ_VARS)

equiv-tsync-routed:
	$(MAKE) --no-print-directory equiv-routed $(TS_EQ_VARS)

# Gate-level test: the netlist stands in for every core of tb_tsync, which
# is built at the default four ports to match it. The checkers that the
# testbench binds into the RTL hierarchy are left out.
TS_GLS_BUILD    = $(BUILD)/gls_tsync
TS_GLS_TESTS   ?= sync_lock_offsets_below
TS_GLS_ARGS    ?=
TS_GLS_TIMEOUT ?= 10800
TS_GLS_TB_DROP  = dv/formal/%
TS_GLS_FLAGS    = -nospecify rtl/common/omp_pkg.sv rtl/tsync/omp_ts_pkg.sv $(TS_NETLIST) $(GLS_CELLS) \
  +define+TS_TB_NETLIST +define+TS_TB_PORTS=4

gls-tsync: $(addprefix gls-tsync-,$(TS_GLS_TESTS))

gls-tsync-%: $(TS_NETLIST)
	@mkdir -p $(TS_GLS_BUILD)/$*
	@printf '%s\n' $(filter-out $(TS_GLS_TB_DROP),$(shell cat dv/tsync/tb_files.f)) > $(TS_GLS_BUILD)/$*/tb_files.f
	@line="$$($(call ts_top_line,$*))"; dir=$(TS_GLS_BUILD)/$*; \
	test -n "$$line" || { echo "no test $* in dv/tests/tsync"; exit 1; }; \
	seed=$$(echo "$$line" | awk '{print $$2}'); \
	plusargs=$$(echo "$$line" | awk '{for (i = 3; i <= NF; i++) printf "%s ", $$i}'); \
	echo "gate-level $* seed $$seed $(TS_GLS_ARGS) $$plusargs"; \
	/usr/bin/time -f "%e s, peak %M kB" -o $$dir/usage.txt \
	  timeout $(TS_GLS_TIMEOUT) $(SIM) $(TS_SIM_FLAGS) $(TS_GLS_FLAGS) -f $$dir/tb_files.f --top tb_tsync \
	  --seed $$seed +TEST=$* $(TS_GLS_ARGS) $$plusargs > $$dir/sim.log 2>&1; \
	rc=$$?; \
	if [ $$rc -eq 0 ] && grep -q "^TEST PASSED" $$dir/sim.log; then \
	  echo "PASS gate-level $* ($$(tail -n 1 $$dir/usage.txt))"; \
	else echo "FAIL gate-level $* exit $$rc ($$(tail -n 1 $$dir/usage.txt), $$dir/sim.log)"; \
	  tail -n 20 $$dir/sim.log; exit 1; fi

# Reset from unknown state with both resets, probes written as for the port
TS_RESET_X_BUILD = $(TS_GLS_BUILD)/reset_x

reset-x-tsync: $(TS_NETLIST)
	@mkdir -p $(TS_RESET_X_BUILD)
	awk -f dv/gls/flop_probes.awk $(TS_NETLIST) > $(TS_RESET_X_BUILD)/reset_x_flops.svh
	@dir=$(TS_RESET_X_BUILD); \
	/usr/bin/time -f "%e s, peak %M kB" -o $$dir/usage.txt \
	  $(SIM) $(SIM_FLAGS) -nospecify rtl/common/omp_pkg.sv rtl/tsync/omp_ts_pkg.sv $(TS_NETLIST) $(GLS_CELLS) \
	  +incdir+$$dir dv/gls/tb_tsync_reset_x.sv --top tb_tsync_reset_x --seed 1 \
	  +FLOPS=$$dir/x_flops.txt > $$dir/sim.log 2>&1; \
	rc=$$?; echo "exit $$rc, $$(tail -n 1 $$dir/usage.txt)"; \
	grep "flops still unknown" $$dir/sim.log; \
	if [ $$rc -eq 0 ] && grep -q "^TEST PASSED" $$dir/sim.log; then echo "PASS reset from unknown state"; \
	else grep -m 10 "Error\|error" $$dir/sim.log; tail -n 5 $$dir/sim.log; exit 1; fi

.DEFAULT_GOAL := $(synth_saved_goal)
