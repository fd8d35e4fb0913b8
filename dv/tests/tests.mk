# Top-level tests. Each line of a list is "<name> <seed> [+plusargs]", and a
# trailing "# KNOWN: <reason>" marks a known failure.

TOP_BUILD  := $(BUILD)/top
TOP_LISTS  := dv/tests/list_tx.txt dv/tests/list_gcl.txt dv/tests/list_cc.txt dv/tests/list_rx.txt dv/tests/list_cls.txt dv/tests/list_frer.txt dv/tests/list_sys.txt dv/tests/list_regs.txt
TB_F       := dv/tb/tb_files.f
PYTHON     ?= python3
TOP_TESTS   = $(shell sed -e 's/\#.*//' $(wildcard $(TOP_LISTS)) | awk 'NF {print $$1}')

# A test's line without its comment, and the reason of a known failure
top_line = sed -e 's/\#.*//' $(wildcard $(TOP_LISTS)) | awk '$$1 == "$(1)"'
top_known = grep -h -E "^[[:space:]]*$(1)[[:space:]].*\#[[:space:]]*KNOWN:" $(wildcard $(TOP_LISTS)) | sed -e 's/.*KNOWN:[[:space:]]*//' | head -n 1

.PHONY: top top-list
top: $(addprefix run-top-,$(TOP_TESTS))
	@passed=0; failed=0; known=0; \
	for name in $(TOP_TESTS); do \
	  result=$$(cat $(TOP_BUILD)/$$name/result 2>/dev/null || echo FAIL); \
	  reason=$$($(call top_known,$$name)); \
	  if [ "$$result" = PASS ]; then echo "PASS $$name"; passed=$$((passed + 1)); \
	  elif [ -n "$$reason" ]; then echo "KNOWN $$name ($$reason)"; known=$$((known + 1)); \
	  else echo "FAIL $$name"; failed=$$((failed + 1)); fi; \
	done; \
	echo "$$known known failures"; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

top-list:
	@echo $(TOP_TESTS)

# Frame libraries of every listed test, written by one run of the script and
# again only when a list or the script changes. Started once per test, the
# script spent most of its time importing scapy. A test whose library is
# missing writes its own.
TOP_FRAMES := $(TOP_BUILD)/frames.done

$(TOP_FRAMES): $(wildcard $(TOP_LISTS)) dv/scripts/gen_frames.py
	@mkdir -p $(TOP_BUILD)
	@rm -f $@ $(TOP_BUILD)/*/frames.hex $(TOP_BUILD)/*/frames_index.hex
	@if $(PYTHON) dv/scripts/gen_frames.py $$(sed -e 's/\#.*//' $(wildcard $(TOP_LISTS)) \
	      | awk 'NF {printf " --seed %s --out $(TOP_BUILD)/%s/frames", $$2, $$1}') \
	      > $(TOP_BUILD)/frames.log 2>&1; then touch $@; \
	else echo "frame libraries not written ($(TOP_BUILD)/frames.log)"; fi

# One test: frames, simulation, capture check. The result file is written
# whatever happens, so that a failure never stops the other tests.
run-top-%: | $(TOP_FRAMES)
	@mkdir -p $(TOP_BUILD)/$*
	@rm -f $(TOP_BUILD)/$*/result
	@line="$$($(call top_line,$*))"; \
	if [ -z "$$line" ]; then echo "no test $* in $(TOP_LISTS)"; echo FAIL > $(TOP_BUILD)/$*/result; exit 0; fi; \
	seed=$$(echo "$$line" | awk '{print $$2}'); \
	plusargs=$$(echo "$$line" | awk '{for (i = 3; i <= NF; i++) printf "%s ", $$i}'); \
	dir=$(TOP_BUILD)/$*; \
	status=FAIL; \
	if [ -s $$dir/frames_index.hex ] \
	   || $(PYTHON) dv/scripts/gen_frames.py --seed $$seed --out $$dir/frames > $$dir/frames.log 2>&1; then \
	  start=$$(date +%s.%N); \
	  $(call sim_cmd,$(RTL_F) $(MACRO_F) $(TB_F),tb_top,$$seed,+TEST=$* +FRAMES=$$dir/frames +LOGDIR=$$dir $$plusargs) > $$dir/sim.log 2>&1; \
	  rc=$$?; \
	  end=$$(date +%s.%N); \
	  awk -v s=$$start -v e=$$end 'BEGIN {printf "%.1f\n", e - s}' > $$dir/time.txt; \
	  if [ $$rc -eq 0 ] && grep -q "^TEST PASSED" $$dir/sim.log \
	     && $(PYTHON) dv/scripts/check_capture.py --dir $$dir > $$dir/capture.log 2>&1; then \
	    status=PASS; \
	  fi; \
	fi; \
	echo $$status > $$dir/result

top-%: run-top-%
	@result=$$(cat $(TOP_BUILD)/$*/result); \
	reason=$$($(call top_known,$*)); \
	if [ "$$result" = PASS ]; then echo "PASS $*"; \
	elif [ -n "$$reason" ]; then echo "KNOWN $* ($$reason)"; \
	else echo "FAIL $* ($(TOP_BUILD)/$*/sim.log)"; exit 1; fi
