# Line and branch coverage of the RTL

COV_BUILD := $(BUILD)/cov
COV_GOAL ?= 90
COV_KNOWN := doc/known_issues.rst
COV_WAIVERS := dv/coverage_waivers.txt

# Verilate without --build so that the C++ compile joins the job server of this make.
# Compile the one-time setup code at -O0, because its one function registers thousands
# of cover points; this halves the build and costs no run time.
COV_VL_FLAGS := --cc --exe --main --timing --assert -j $(JOBS) \
  -y $(ROOT)/rtl/ram/models -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
  --x-assign unique --x-initial unique -O2 \
  -CFLAGS "-std=gnu++17 -I$(ROOT)/dv/model" \
  --coverage-line --coverage-user
COV_CXX_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
COV_TB_LIBS := $(addprefix -y ,$(filter-out rtl/pkg/ rtl/if/ rtl/top/,$(sort $(dir $(wildcard rtl/*/*.sv)))))
COV_TB_MODEL_C := $(filter-out %_selftest.c,$(wildcard $(ROOT)/dv/model/*.c))

# short top-level tests and every unit test, top level first since it builds longest
COV_UNIT_TESTS := $(sort $(notdir $(patsubst %/tb.f,%,$(wildcard dv/unit/*/tb.f))))
COV_TOP_TESTS := $(sort $(basename $(notdir $(shell grep -L -w -e '+long' dv/tests/*.test 2>/dev/null))))
COV_RUNS := $(addprefix top-,$(COV_TOP_TESTS)) $(addprefix unit-,$(COV_UNIT_TESTS))

# Start the runs that took longest in the last coverage run first, so that no long run is left
# to the end while the other jobs sit idle. Runs without a time keep the order above.
COV_TIMES := $(COV_BUILD)/times
COV_ORDER := $(shell for run in $(COV_RUNS); do \
  echo "$$(cat $(COV_TIMES)/$$run 2>/dev/null || echo 0) $$run"; done | sort -s -k1,1 -n -r | cut -d' ' -f2)

.PHONY: coverage coverage-runs coverage-force
.PRECIOUS: $(COV_BUILD)/tb/Vtb $(COV_BUILD)/unit/%/Vtb

# Run every test, then merge and check even when a build or run failed. The check
# fails on any run without a result, so the status of the runs is not needed here.
coverage:
	@rm -rf $(COV_BUILD)/data
	@echo "coverage: $(words $(COV_TOP_TESTS)) top-level and $(words $(COV_UNIT_TESTS)) unit tests, $(JOBS) at a time"
	@start=$$(date +%s); \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j $(JOBS) coverage-runs \
	  || echo "coverage: a build failed"; \
	  echo "coverage: builds and runs took $$(($$(date +%s) - start)) s"
	@python3 scripts/cov_report.py --build $(COV_BUILD) --goal $(COV_GOAL) --known $(COV_KNOWN) \
	  --waivers $(COV_WAIVERS) $(COV_RUNS)

coverage-runs: $(addprefix $(COV_BUILD)/data/,$(addsuffix .rc,$(COV_ORDER)))

# Verilator and the C++ make decide what is out of date, so the builds are always entered.
coverage-force:

$(COV_BUILD)/tb/Vtb: coverage-force
	@mkdir -p $(COV_BUILD)/tb
	@echo "coverage tb: building"
	@date +%s > $(COV_BUILD)/tb/build.start
	@$(VERILATOR) $(COV_VL_FLAGS) --top-module tb -Mdir $(COV_BUILD)/tb \
	  $(COV_TB_LIBS) -f $(RTL_F) -f $(MODELS_F) -F dv/tb/tb.f $(COV_TB_MODEL_C) \
	  > $(COV_BUILD)/tb/build.log 2>&1 || { tail -40 $(COV_BUILD)/tb/build.log; exit 1; }
	@$(MAKE) --no-print-directory -C $(COV_BUILD)/tb -f Vtb.mk $(COV_CXX_OPT) \
	  >> $(COV_BUILD)/tb/build.log 2>&1 || { tail -40 $(COV_BUILD)/tb/build.log; exit 1; }
	@echo "coverage tb: built in $$(($$(date +%s) - $$(cat $(COV_BUILD)/tb/build.start))) s"

$(COV_BUILD)/unit/%/Vtb: coverage-force
	@mkdir -p $(COV_BUILD)/unit/$*
	@echo "coverage unit $*: building"
	@date +%s > $(COV_BUILD)/unit/$*/build.start
	@$(VERILATOR) $(COV_VL_FLAGS) --top-module tb -Mdir $(COV_BUILD)/unit/$* -F dv/unit/$*/tb.f \
	  > $(COV_BUILD)/unit/$*/build.log 2>&1 || { tail -40 $(COV_BUILD)/unit/$*/build.log; exit 1; }
	@$(MAKE) --no-print-directory -C $(COV_BUILD)/unit/$* -f Vtb.mk $(COV_CXX_OPT) \
	  >> $(COV_BUILD)/unit/$*/build.log 2>&1 || { tail -40 $(COV_BUILD)/unit/$*/build.log; exit 1; }
	@echo "coverage unit $*: built in $$(($$(date +%s) - $$(cat $(COV_BUILD)/unit/$*/build.start))) s"

# Keep the exit code of each run for the report, which weighs it against the known issues.
$(COV_BUILD)/data/top-%.rc: $(COV_BUILD)/tb/Vtb
	@mkdir -p $(COV_BUILD)/data $(COV_TIMES)
	@echo "coverage top $*: running"
	@start=$$(date +%s); cd $(COV_BUILD)/tb && ./Vtb $(TB_RUN_FLAGS) +test=$* $$(cat $(ROOT)/dv/tests/$*.test) \
	  +verilator+coverage+file+$(COV_BUILD)/data/top-$*.dat > $(COV_BUILD)/data/top-$*.log 2>&1; \
	  echo $$? > $@; echo $$(($$(date +%s) - start)) > $(COV_TIMES)/top-$*; \
	  echo "coverage top $*: exit $$(cat $@) after $$(cat $(COV_TIMES)/top-$*) s"

$(COV_BUILD)/data/unit-%.rc: $(COV_BUILD)/unit/%/Vtb
	@mkdir -p $(COV_BUILD)/data $(COV_TIMES)
	@echo "coverage unit $*: running"
	@start=$$(date +%s); cd $(COV_BUILD)/unit/$* && ./Vtb $(VL_RUN_FLAGS) +seed=$(SEED) \
	  +verilator+coverage+file+$(COV_BUILD)/data/unit-$*.dat > $(COV_BUILD)/data/unit-$*.log 2>&1; \
	  echo $$? > $@; echo $$(($$(date +%s) - start)) > $(COV_TIMES)/unit-$*; \
	  echo "coverage unit $*: exit $$(cat $@) after $$(cat $(COV_TIMES)/unit-$*) s"
