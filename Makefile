# Omphacite-TSN build and test targets
#
# CI runs `make ci`. make model, synth, pnr, gls, reset-x and equiv run
# outside CI.

BUILD   ?= build
PYTHON  ?= python3
RTL_F   := rtl/omp_tsn_port.f
MACRO_F := rtl/macros.f
TS_RTL_F := rtl/omp_tsync.f
UNITS   := $(sort $(notdir $(wildcard dv/unit/*)))

include tools/tools.mk
-include dv/tests/tests.mk
-include dv/tsync/tests.mk
-include dv/tsync/ports.mk

.PHONY: all ci lint test test-verilator elab unit coverage model formal formal-tsync mutants mutants-ci mutants-equiv clean
all: lint test elab

ci: lint test elab mutants-ci formal coverage

$(BUILD):
	@mkdir -p $@

# Lint of the shipped build, waivers with reasons in rtl/lint_waivers.vlt
lint: | $(BUILD)
	verilator --lint-only -Wall --top-module omp_tsn_port rtl/lint_waivers.vlt -f $(RTL_F) -f $(MACRO_F) \
	  > $(BUILD)/lint_verilator.txt 2>&1 || (cat $(BUILD)/lint_verilator.txt; exit 1)
	slang --top omp_tsn_port -f $(RTL_F) -f $(MACRO_F) --error-limit 50 \
	  > $(BUILD)/lint_slang.txt 2>&1 || (cat $(BUILD)/lint_slang.txt; exit 1)
	@if grep -q "warning:" $(BUILD)/lint_slang.txt; then cat $(BUILD)/lint_slang.txt; exit 1; fi
	verilator --lint-only -Wall --top-module omp_tsync rtl/lint_waivers.vlt -f $(TS_RTL_F) \
	  > $(BUILD)/lint_verilator_tsync.txt 2>&1 || (cat $(BUILD)/lint_verilator_tsync.txt; exit 1)
	slang --top omp_tsync -f $(TS_RTL_F) --error-limit 50 \
	  > $(BUILD)/lint_slang_tsync.txt 2>&1 || (cat $(BUILD)/lint_slang_tsync.txt; exit 1)
	@if grep -q "warning:" $(BUILD)/lint_slang_tsync.txt; then cat $(BUILD)/lint_slang_tsync.txt; exit 1; fi
	@echo "lint clean"

# Self-checking tests: unit testbenches, then the top-level suites of the
# port and of the time synchronization core
test: unit top ts-top ts-ports

# Unit tests: dv/unit/NAME/files.f, top tb_NAME, seeds in dv/unit/NAME/seeds.
# A unit of another block names the make variable of its design file list in
# dv/unit/NAME/rtl.
# A seed listed in dv/unit/NAME/known with its reason is a known failure: it
# still runs and is reported, but does not fail the target.
unit: $(addprefix unit-,$(UNITS))

unit_rtl = $(if $(wildcard dv/unit/$(1)/rtl),$($(strip $(shell cat dv/unit/$(1)/rtl))),$(RTL_F) $(MACRO_F))

unit-%: | $(BUILD)
	@mkdir -p $(BUILD)/unit/$*
	@for seed in $$(cat dv/unit/$*/seeds 2>/dev/null || echo 1); do \
	  log=$(BUILD)/unit/$*/seed$$seed.log; \
	  known=$$(awk -v s=$$seed '$$1 == s {$$1 = ""; print}' dv/unit/$*/known 2>/dev/null); \
	  if $(call sim_cmd,$(call unit_rtl,$*) dv/unit/$*/files.f,tb_$*,$$seed,) > $$log 2>&1 \
	     && grep -q "^TEST PASSED" $$log; then echo "PASS unit-$* seed $$seed"; \
	  elif [ -n "$$known" ]; then echo "KNOWN unit-$* seed $$seed ($$known)"; \
	  else echo "FAIL unit-$* seed $$seed ($$log)"; tail -n 20 $$log; exit 1; fi; \
	done

# Structural check: no unintended latch, loop, undriven or multiply driven net
elab: | $(BUILD)
	$(ELAB_CMD) > $(BUILD)/elab.txt 2>&1 || (cat $(BUILD)/elab.txt; exit 1)
	@tail -n 3 $(BUILD)/elab.txt
	$(ELAB_TS_CMD) > $(BUILD)/elab_tsync.txt 2>&1 || (cat $(BUILD)/elab_tsync.txt; exit 1)
	@tail -n 3 $(BUILD)/elab_tsync.txt

# Every unit seed and top-level test of the port and of the time
# synchronization core under Verilator, from one coverage build per
# testbench and set of defines. Line and branch coverage is merged into one
# report and tallied apart: rtl/ from the port's runs with the cover points
# of dv/tb/omp_cover.sv, and rtl/tsync/ from the core's runs. It fails on a
# failed run, a figure of either block below 90%, a file of either block with
# code but no coverage data, or a cover point without a hit. Known failures
# are those of the lists, dv/unit/NAME/known and, under Verilator alone,
# dv/coverage/known_verilator.tsv.
VL_JOBS ?= $(shell nproc)
VL_FILES = --rtl-f $(RTL_F) --macro-f $(MACRO_F) --tb-f $(TB_F) --ts-rtl-f $(TS_RTL_F)
coverage: | $(BUILD)
	$(PYTHON) dv/coverage/run_coverage.py --jobs $(VL_JOBS) --build $(BUILD)/cov $(VL_FILES)

# The same runs judged as tests only, reusing the coverage build when current
test-verilator: | $(BUILD)
	$(PYTHON) dv/coverage/run_coverage.py --tests-only --reuse --jobs $(VL_JOBS) --build $(BUILD)/cov \
	  $(VL_FILES)

# Murphi models of the protocols, outside CI
model: | $(BUILD)
	$(PYTHON) dv/model/run_models.py --build $(BUILD)/model

# SymbiYosys proofs and the planted bugs of dv/formal/planted_bugs.tsv, as
# many tasks at a time as make's -j or the cores allow, each with its own
# limit of CPU seconds
formal: | $(BUILD)
	cd dv/formal && $(PYTHON) run_formal.py --build $(abspath $(BUILD))/formal --planted

# The same for the time synchronization core's setups alone
TS_FORMAL_TASKS = $(foreach s,arith clock msg,tsync/$(s).sby:prove tsync/$(s).sby:cover) \
  $(foreach s,service reset reset_edge,tsync/$(s).sby:bmc tsync/$(s).sby:cover)
formal-tsync: | $(BUILD)
	cd dv/formal && $(PYTHON) run_formal.py --build $(abspath $(BUILD))/formal_tsync --planted \
	  $(TS_FORMAL_TASKS)

# Deliberate one-line faults, table in dv/mutants/mutants.tsv
mutants: | $(BUILD)
	$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants --all

mutants-ci: | $(BUILD)
	$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants

# Equivalence proofs of the survivors listed in dv/mutants/equiv, outside CI
mutants-equiv: | $(BUILD)
	cd dv/mutants && $(PYTHON) prove_equiv.py --build $(abspath $(BUILD))/equiv

clean:
	rm -rf $(BUILD)
