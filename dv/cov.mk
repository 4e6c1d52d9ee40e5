# Line and branch coverage of the RTL

COV_GOAL ?= 90
COV_KNOWN := doc/known_issues.rst
COV_WAIVERS := dv/coverage_waivers.txt

# short top-level tests and every unit test
COV_UNIT_TESTS := $(UNIT_TESTS)
COV_TOP_TESTS := $(sort $(basename $(notdir $(shell grep -L -w -e '+long' dv/tests/*.test 2>/dev/null))))
COV_RUNS := $(addprefix top-,$(COV_TOP_TESTS)) $(addprefix unit-,$(COV_UNIT_TESTS))

# Start the runs that took longest last time first, so that no long run is left to the end
# while the other jobs sit idle. Runs without a time keep the order above. The times are read
# only for coverage-runs, because every test target parses this file and one process per run
# would cost each test about a second of CPU time.
COV_ORDER := $(COV_RUNS)
ifneq ($(filter coverage-runs,$(MAKECMDGOALS)),)
COV_ORDER := $(shell for run in $(COV_RUNS); do \
  echo "$$(cat $(COV_TIMES)/$$run 2>/dev/null || echo 0) $$run"; done | sort -s -k1,1 -n -r | cut -d' ' -f2)
endif

.PHONY: coverage coverage-runs coverage-clean

# Merge and check the data that make test left, running first every test whose data is
# missing or older than its build or its test file. The check fails on any run without a
# result, so the status of the runs is not needed here.
coverage:
	@reused=0; for run in $(COV_RUNS); do test -f $(COV_DATA)/$$run.rc && reused=$$((reused + 1)); done; \
	  echo "coverage: $(words $(COV_TOP_TESTS)) top-level and $(words $(COV_UNIT_TESTS)) unit tests," \
	    "$$reused with data from an earlier run, $(JOBS) at a time"
	@start=$$(date +%s); \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j $(JOBS) coverage-runs \
	  || echo "coverage: a build failed"; \
	  echo "coverage: builds and runs took $$(($$(date +%s) - start)) s"
	@python3 scripts/cov_report.py --build $(COV_BUILD) --goal $(COV_GOAL) --known $(COV_KNOWN) \
	  --waivers $(COV_WAIVERS) $(COV_RUNS)

# Drop the kept data, so that the next make coverage runs every test again
coverage-clean:
	rm -rf $(COV_DATA)

coverage-runs: $(addprefix $(COV_DATA)/,$(addsuffix .rc,$(COV_ORDER)))

# Run a missing test through its test target. A run that ends before writing its exit code,
# such as the first of two runs failing, leaves the exit code of that target.
$(COV_DATA)/top-%.rc: $(TB_BUILD)/Vtb dv/tests/%.test
	@echo "coverage top $*: running"
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) test-top-$* > /dev/null 2>&1; \
	  status=$$?; test -f $@ || echo $$status > $@; \
	  echo "coverage top $*: exit $$(cat $@) after $$(cat $(COV_TIMES)/top-$* 2>/dev/null || echo 0) s"

$(COV_DATA)/unit-%.rc: $(BUILD)/unit/%/Vtb
	@echo "coverage unit $*: running"
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) test-unit-$* > /dev/null 2>&1; \
	  status=$$?; test -f $@ || echo $$status > $@; \
	  echo "coverage unit $*: exit $$(cat $@) after $$(cat $(COV_TIMES)/unit-$* 2>/dev/null || echo 0) s"
