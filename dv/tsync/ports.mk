# Tests of the time synchronization core with two real ports

TS_PORTS_BUILD   = $(BUILD)/ts_ports
TS_PORTS_LIST    = dv/tests/tsync_ports/list_ports.txt
TS_PORTS_TESTS   = $(shell sed -e 's/\#.*//' $(TS_PORTS_LIST) | awk 'NF {print $$1}')
TS_PORTS_TIMEOUT ?= 1800

# Reason of a list line that ends in "# KNOWN: <reason>"
ts_ports_known = grep -h -E "^[[:space:]]*$(1)[[:space:]].*\#[[:space:]]*KNOWN:" $(TS_PORTS_LIST) | sed -e 's/.*KNOWN:[[:space:]]*//' | head -n 1

# One test, named by $(1), which may be a shell variable. It passes with
# TEST PASSED, a zero exit and a passing capture check. The result file is
# written whatever happens, so that a failure never stops the other tests.
define ts_ports_run
dir=$(TS_PORTS_BUILD)/$(1); \
mkdir -p $$dir; \
rm -f $$dir/result $$dir/capture.pcap $$dir/capture_expected.tsv; \
line=$$(sed -e 's/\#.*//' $(TS_PORTS_LIST) | awk -v name=$(1) '$$1 == name'); \
if [ -z "$$line" ]; then echo "no test $(1) in $(TS_PORTS_LIST)" > $$dir/sim.log; echo FAIL > $$dir/result; exit 0; fi; \
seed=$$(echo "$$line" | awk '{print $$2}'); \
plusargs=$$(echo "$$line" | awk '{for (i = 3; i <= NF; i++) printf "%s ", $$i}'); \
start=$$(date +%s); \
timeout $(TS_PORTS_TIMEOUT) $(call ts_sim_cmd,$(RTL_F) $(MACRO_F) $(TS_RTL_F) dv/tsync/tb_ports_files.f,tb_tsync_ports,$$seed,+TEST=$(1) +CAPTURE_DIR=$$dir $$plusargs) > $$dir/sim.log 2>&1; \
rc=$$?; \
echo $$(( $$(date +%s) - start )) > $$dir/time.txt; \
$(PYTHON) dv/scripts/check_ptp_capture.py $$dir/capture.pcap $$dir/capture_expected.tsv > $$dir/capture.log 2>&1; \
capture=$$?; \
status=FAIL; \
if [ $$rc -eq 0 ] && grep -q "^TEST PASSED" $$dir/sim.log && [ $$capture -eq 0 ]; then status=PASS; fi; \
echo $$status > $$dir/result
endef

# Result line
define ts_ports_report
result=$$(cat $(TS_PORTS_BUILD)/$(1)/result 2>/dev/null || echo FAIL); \
reason=$$($(call ts_ports_known,$(1))); \
if [ "$$result" = PASS ]; then echo "PASS $(1)"; \
elif [ -n "$$reason" ]; then echo "KNOWN $(1) ($$reason)"; \
else echo "FAIL $(1) ($(TS_PORTS_BUILD)/$(1)/sim.log, capture.log)"; fi
endef

.PHONY: ts-ports ts-ports-list
ts-ports:
	@for name in $(TS_PORTS_TESTS); do ( $(call ts_ports_run,$$name) ) & done; wait; \
	passed=0; failed=0; \
	for name in $(TS_PORTS_TESTS); do \
	  line=$$($(call ts_ports_report,$$name)); \
	  echo "$$line"; \
	  case "$$line" in PASS*) passed=$$((passed + 1));; FAIL*) failed=$$((failed + 1));; esac; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

ts-ports-list:
	@echo $(TS_PORTS_TESTS)

ts-ports-%:
	@( $(call ts_ports_run,$*) ); \
	line=$$($(call ts_ports_report,$*)); \
	echo "$$line"; \
	case "$$line" in FAIL*) exit 1;; esac
