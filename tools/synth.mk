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

.PHONY: synth pnr gls reset-x equiv equiv-units
synth: synth-$(SYNTH_TOP)

synth_run = mkdir -p $(SYN_BUILD)/$(1) && \
  gatesyn tools/synth.tcl $(1) $(RTL_F) $(MACRO_F) $(SYNTH_SDC) $(SYN_BUILD)/$(1) \
  > $(SYN_BUILD)/$(1)/synth.log 2>&1 || (tail -n 20 $(SYN_BUILD)/$(1)/synth.log; exit 1)

synth-%: | $(BUILD)
	$(call synth_run,$*)
	@grep "FLOW-040" $(SYN_BUILD)/$*/synth.log
	@cat $(SYN_BUILD)/$*/summary.txt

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

# Gate-level simulation of the synthesized port with the kit's cell models,
# zero delay. The testbench's probes and binds into the RTL hierarchy
# (GLS_TB_DROP) are left out.
# The whole-port test sends frames both ways with the gate list, preemption
# and the classifier on, and reads nothing inside the design.
GLS_BUILD = $(BUILD)/gls
GLS_TESTS ?= sys_all_10g
GLS_ARGS ?=
GLS_TB_DROP = +define+OMP_CLS_PROBE dv/formal/% dv/tb/omp_cover%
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

# Equivalence of a netlist to the RTL. The checker refuses inputs in its
# working folder and paths through links, so the inputs are copied one
# folder below. EQ_NETLIST is the routed netlist unless given.
EQ_WORK    = $(abspath $(BUILD))/equiv/$(PNR_TOP)
EQ_NETLIST ?= $(PNR_RESULTS)/6_final.v
EQ_STAGES  = $(SYN_BUILD)/$(PNR_TOP)/stages
EQ_MACROS  = $(foreach model,$(shell cat $(MACRO_F)),$(ASAP7)/lib/NLDM/$(basename $(notdir $(model))).lib)
EQ_CELLS   = $(foreach kind,AO INVBUF OA SEQ SIMPLE,$(wildcard $(ASAP7)/lib/NLDM/asap7sc7p5t_$(kind)_RVT_SS_nldm_*.lib*))
EQ_RTL     = $(shell cat $(RTL_F))
EQ_CLOCK  ?= clk
EQ_RESET  ?= rst_n
EQ_WALL_S ?= 1500

equiv:
	test -f $(EQ_NETLIST) && test -d $(EQ_STAGES)
	rm -rf $(EQ_WORK) && mkdir -p $(EQ_WORK)/in/lib
	for lib in $(EQ_CELLS) $(EQ_MACROS); do \
	  case $$lib in *.gz) gunzip -c $$lib > $(EQ_WORK)/in/lib/$$(basename $$lib .gz);; \
	  *) cp $$lib $(EQ_WORK)/in/lib/;; esac; done
	cp $(EQ_NETLIST) $(EQ_WORK)/in/net.v
	cp -r $(EQ_STAGES) $(EQ_WORK)/in/stages
	gatesyn ref --top $(PNR_TOP) $$(for lib in $(EQ_WORK)/in/lib/*.lib; do printf -- "--lib %s " $$lib; done) \
	  -o $(EQ_WORK)/in/ref.v --findings $(EQ_WORK)/in/findings.txt $(EQ_RTL) > $(EQ_WORK)/ref.log 2>&1 \
	  || (tail -n 20 $(EQ_WORK)/ref.log; exit 1)
	@cd $(EQ_WORK) && golden_x=free && \
	  if grep -q -E "^(x|undriven|full_case|parallel_case)\b" in/findings.txt; then golden_x=dont_care; fi && \
	  libs=$$(ls in/lib/*.lib | sed "s/.*/'&'/" | paste -s -d, -) && \
	  sed -e "s/@TOP@/$(PNR_TOP)/g" -e "s/@GOLDEN_X@/$$golden_x/" -e "s|@LIBS@|$$libs|" \
	    -e "s/@CLOCK@/$(EQ_CLOCK)/" -e "s/@RESET@/$(EQ_RESET)/" -e "s/@WALL_S@/$(EQ_WALL_S)/" \
	    $(abspath tools/equiv.yaml) > job.yaml && \
	  echo "golden_x: $$golden_x ($$(grep -c . in/findings.txt) findings in in/findings.txt)"
	cd $(EQ_WORK) && start=$$(date +%s) && \
	  { eqcheck --config job.yaml > eqcheck.out 2>&1; echo $$? > exit_code; } ; \
	  echo "$(PNR_TOP): exit $$(cat exit_code) after $$(( $$(date +%s) - start )) s" | tee result.txt; \
	  tail -n 5 eqcheck.out; test "$$(cat exit_code)" = 0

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
	$(MAKE) --no-print-directory equiv PNR_TOP=$* EQ_NETLIST=$(SYN_BUILD)/$*/$*.v \
	  EQ_CLOCK=clk_i EQ_RESET=rst_ni

.DEFAULT_GOAL := $(synth_saved_goal)
