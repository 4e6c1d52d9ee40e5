# Samarinda-ECC build and test

SHELL := /bin/bash
ROOT := $(CURDIR)
BUILD := $(ROOT)/build
JOBS ?= $(shell nproc)
SEED ?= 1

RTL_F := rtl/sam_rtl.f
MODELS_F := rtl/sam_ram_models.f
TOP := sam_top

VERILATOR ?= verilator
SLANG ?= slang

# Share compiled objects between the simulator builds when ccache is installed. Keep the cache in
# the build folder unless CCACHE_DIR is set, because CI may run with an empty HOME.
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(BUILD)/ccache
export CCACHE_BASEDIR ?= $(ROOT)
export CCACHE_NOHASHDIR ?= 1
endif

# Every test runs on one simulator build per testbench, with assertions, line and branch
# coverage and the covergroups, and leaves its coverage data for make coverage. The one-time
# setup code registers thousands of cover points in one function, so it compiles at -O0.
VL_FLAGS := --cc --exe --main --timing --assert -j $(JOBS) \
  -y $(ROOT)/rtl/ram/models -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
  --x-assign unique --x-initial unique -O2 \
  -CFLAGS "-std=gnu++17 -I$(ROOT)/dv/model"
VL_COV_FLAGS := --coverage-line --coverage-user

# A unit test spends most of its CPU time in its build, so the unit builds compile the model at
# -Og. The top-level build has its own levels in dv/tb/tb.mk.
UNIT_CXX_OPT := OPT_FAST=-Og OPT_SLOW=-O0 OPT_GLOBAL=-O1
VL_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Compile the generated C++ in the job server of a calling make, or with JOBS jobs alone
SIM_MAKE_JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(JOBS))

# Mutant rows build their unit testbench without coverage. The model code compiles at -Og,
# which takes about a fifth more CPU time to compile than -O0 and runs the unit tests seven
# to eleven times as fast, so that late kills, survivors and baselines stay cheap. Each
# generated file compiles alone, so that ccache compiles again only the files that the row
# changed.
MUTANT_CXX_OPT ?= OPT_FAST=-Og OPT_SLOW=-O0 OPT_GLOBAL=-Og
MUTANT_VL_FLAGS := --output-groups 0
MUTANT_BUILD := $(BUILD)/mutant
# Extra sources ahead of the unit's list, and a run folder and plusargs, given by the mutant runner
MUTANT_VL_FILES ?=
MUTANT_RUN_DIR ?=
MUTANT_RUN_FLAGS ?=

COV_BUILD := $(BUILD)/cov
COV_DATA := $(COV_BUILD)/data
COV_TIMES := $(COV_BUILD)/times

UNIT_TESTS := $(sort $(notdir $(patsubst %/tb.f,%,$(wildcard dv/unit/*/tb.f))))
TOP_TESTS := $(sort $(notdir $(basename $(wildcard dv/tests/*.test))))

.PHONY: all lint test elab test-units test-top model-check mutants clean help

all: lint test elab

help:
	@echo "targets: lint test elab coverage formal mutants test-units test-top test-unit-NAME model-check clean"
	@echo "unit tests: $(UNIT_TESTS)"

# lint, Verilator -Wall and slang on the shipped build
lint:
	@echo "lint: verilator -Wall on $(TOP)"
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) -f $(MODELS_F) rtl/lint_waivers.vlt --top-module $(TOP)
	@echo "lint: slang on $(TOP)"
	$(SLANG) -f $(RTL_F) -f $(MODELS_F) --top $(TOP) -Wextra
	@echo "lint: passed"

# unit tests, each built once with coverage
UNIT_SOURCES := $(wildcard rtl/*/*.sv rtl/*/*/*.sv include/* dv/unit/*.sv dv/model/*.c dv/model/*.h \
  dv/model/*.sv) Makefile
.PRECIOUS: $(BUILD)/unit/%/Vtb
.SECONDEXPANSION:

# Files that a unit list names outside its own folder, such as a reference model shared
# between units
unit_list_files = $(addprefix dv/unit/$1/,$(shell sed -e 's/\#.*//' -e '/^[[:space:]]*[-+]/d' dv/unit/$1/tb.f))

$(BUILD)/unit/%/Vtb: $$(wildcard dv/unit/$$*/*) $$(call unit_list_files,$$*) $(UNIT_SOURCES)
	@mkdir -p $(BUILD)/unit/$*
	@echo "unit $*: building"
	@$(VERILATOR) $(VL_FLAGS) $(VL_COV_FLAGS) --top-module tb -Mdir $(BUILD)/unit/$* -F dv/unit/$*/tb.f \
	  > $(BUILD)/unit/$*/build.log 2>&1 || { tail -40 $(BUILD)/unit/$*/build.log; exit 1; }
	@$(MAKE) --no-print-directory -C $(BUILD)/unit/$* -f Vtb.mk $(SIM_MAKE_JOBS) $(UNIT_CXX_OPT) \
	  >> $(BUILD)/unit/$*/build.log 2>&1 || { tail -40 $(BUILD)/unit/$*/build.log; exit 1; }
	@touch $@

# Run one unit test into COV_DATA. The log, exit code, time and coverage data are kept, and
# the recipe ends with the test's own exit code.
define unit_run
mkdir -p $(COV_DATA) $(COV_TIMES); \
rm -f $(COV_DATA)/unit-$1.rc; \
start=$$(date +%s); \
(cd $(BUILD)/unit/$1 && ./Vtb $(VL_RUN_FLAGS) +seed=$(SEED) \
  +verilator+coverage+file+$(COV_DATA)/unit-$1.dat) 2>&1 | tee $(COV_DATA)/unit-$1.log; \
status=$${PIPESTATUS[0]}; \
echo $$status > $(COV_DATA)/unit-$1.rc; \
echo $$(($$(date +%s) - start)) > $(COV_TIMES)/unit-$1; \
exit $$status
endef

test-unit-%: $(BUILD)/unit/%/Vtb
	@echo "unit $*: running"
	@$(call unit_run,$*)

# The same test on a build without coverage, which stops at its first failed check. The mutant
# runner builds and runs in two steps, so that it can hold back builds when memory is short.
mutant-unit-%: mutant-build-%
	@$(MAKE) --no-print-directory mutant-run-$*

mutant-build-%:
	@mkdir -p $(MUTANT_BUILD)/$*
	@echo "unit $*: building without coverage"
	@$(VERILATOR) $(VL_FLAGS) $(MUTANT_VL_FLAGS) --build --build-jobs $(JOBS) \
	  $(foreach flag,$(MUTANT_CXX_OPT),-MAKEFLAGS $(flag)) --top-module tb \
	  -Mdir $(MUTANT_BUILD)/$* $(MUTANT_VL_FILES) -F dv/unit/$*/tb.f \
	  > $(MUTANT_BUILD)/$*/build.log 2>&1 || { tail -40 $(MUTANT_BUILD)/$*/build.log; exit 1; }

mutant-run-%:
	@echo "unit $*: running"
	@cd $(or $(MUTANT_RUN_DIR),$(MUTANT_BUILD)/$*) && ./Vtb $(VL_RUN_FLAGS) +seed=$(SEED) +stop_on_fail \
	  $(MUTANT_RUN_FLAGS)

test-units:
	@bash scripts/run_tests.sh units $(UNIT_TESTS)

test-top:
	@bash scripts/run_tests.sh top $(TOP_TESTS)

# The runner overlaps the three parts, so the top-level testbench builds while unit tests run
test:
	@bash scripts/run_tests.sh all $(UNIT_TESTS) -- $(TOP_TESTS)

# reference model self-test and cross-check against galois and reedsolo
model-check:
	python3 scripts/model_check.py

-include dv/tb/tb.mk
-include dv/cov.mk
-include tools/tools.mk

# deliberate one-line test bugs of the units listed in dv/mutants/ready.txt
mutants:
	@python3 scripts/mutants.py run --parallel $(JOBS)

clean:
	rm -rf $(BUILD)
