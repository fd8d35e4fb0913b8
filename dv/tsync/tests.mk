# Top-level tests of the time synchronization core. Each line of a list is
# "<name> <seed> [+plusargs]", and a trailing "# KNOWN: <reason>" marks a
# known failure.

TS_TOP_BUILD  = $(BUILD)/ts_top
TS_TOP_LISTS  = $(sort $(wildcard dv/tests/tsync/list_*.txt))
TS_TOP_TESTS  = $(shell sed -e 's/\#.*//' $(TS_TOP_LISTS) | awk 'NF {print $$1}')
TS_TIMEOUT   ?= 5400

# A test's line without its comment, and the reason of a known failure
ts_top_line = sed -e 's/\#.*//' $(TS_TOP_LISTS) | awk '$$1 == "$(1)"'
ts_top_known = grep -h -E "^[[:space:]]*$(1)[[:space:]].*\#[[:space:]]*KNOWN:" $(TS_TOP_LISTS) | sed -e 's/.*KNOWN:[[:space:]]*//' | head -n 1

.PHONY: ts-top ts-top-list ts-long
ts-top: $(addprefix ts-run-,$(TS_TOP_TESTS))
	@passed=0; failed=0; \
	for name in $(TS_TOP_TESTS); do \
	  result=$$(cat $(TS_TOP_BUILD)/$$name/result 2>/dev/null || echo FAIL); \
	  reason=$$($(call ts_top_known,$$name)); \
	  if [ "$$result" = PASS ]; then echo "PASS $$name"; passed=$$((passed + 1)); \
	  elif [ -n "$$reason" ]; then echo "KNOWN $$name ($$reason)"; \
	  else echo "FAIL $$name ($(TS_TOP_BUILD)/$$name/sim.log)"; failed=$$((failed + 1)); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

ts-top-list:
	@echo $(TS_TOP_TESTS)

# The loaded Sync chains at 2.5 and 10 Gb/s and with the oscillators at the
# +-100 ppm edges, outside CI for their run time
ts-long:
	$(MAKE) ts-top TS_TOP_LISTS=dv/tests/tsync/long_sync.txt

# One test. The result file is written whatever happens, so that a failure
# never stops the other tests. A run cut by the time limit fails.
ts-run-%:
	@mkdir -p $(TS_TOP_BUILD)/$*
	@rm -f $(TS_TOP_BUILD)/$*/result
	@line="$$($(call ts_top_line,$*))"; \
	dir=$(TS_TOP_BUILD)/$*; \
	if [ -z "$$line" ]; then echo "no test $* in dv/tests/tsync"; echo FAIL > $$dir/result; exit 0; fi; \
	seed=$$(echo "$$line" | awk '{print $$2}'); \
	plusargs=$$(echo "$$line" | awk '{for (i = 3; i <= NF; i++) printf "%s ", $$i}'); \
	status=FAIL; \
	start=$$(date +%s.%N); \
	timeout $(TS_TIMEOUT) $(call ts_sim_cmd,$(TS_RTL_F) dv/tsync/tb_files.f,tb_tsync,$$seed,+TEST=$* $$plusargs) > $$dir/sim.log 2>&1; \
	rc=$$?; \
	end=$$(date +%s.%N); \
	awk -v s=$$start -v e=$$end 'BEGIN {printf "%.1f\n", e - s}' > $$dir/time.txt; \
	if [ $$rc -eq 0 ] && grep -q "^TEST PASSED" $$dir/sim.log; then status=PASS; fi; \
	echo $$status > $$dir/result

ts-top-%: ts-run-%
	@result=$$(cat $(TS_TOP_BUILD)/$*/result); \
	reason=$$($(call ts_top_known,$*)); \
	if [ "$$result" = PASS ]; then echo "PASS $*"; \
	elif [ -n "$$reason" ]; then echo "KNOWN $* ($$reason)"; \
	else echo "FAIL $* ($(TS_TOP_BUILD)/$*/sim.log)"; exit 1; fi
