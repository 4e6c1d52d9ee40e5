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

# C++ optimization of the simulators. The mutant runner lowers it, because each of its runs
# builds a testbench for a few seconds of simulation.
SIM_CXX_OPT ?= -O2

# The macro models share one module, which unit lists find by library search.
VL_SIM_FLAGS := --binary --timing --assert -j $(JOBS) --build-jobs $(JOBS) \
  -y $(ROOT)/rtl/ram/models -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
  --x-assign unique --x-initial unique -O2 \
  -CFLAGS "$(SIM_CXX_OPT) -std=gnu++17 -I$(ROOT)/dv/model"
VL_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

UNIT_TESTS := $(sort $(notdir $(patsubst %/tb.f,%,$(wildcard dv/unit/*/tb.f))))
TOP_TESTS := $(sort $(notdir $(basename $(wildcard dv/tests/*.test))))

.PHONY: all lint test elab test-units test-top model-check mutants clean help

all: lint test elab

help:
	@echo "targets: lint test elab test-units test-top test-unit-NAME model-check clean"
	@echo "unit tests: $(UNIT_TESTS)"

# lint, Verilator -Wall and slang on the shipped build
lint:
	@echo "lint: verilator -Wall on $(TOP)"
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) -f $(MODELS_F) rtl/lint_waivers.vlt --top-module $(TOP)
	@echo "lint: slang on $(TOP)"
	$(SLANG) -f $(RTL_F) -f $(MODELS_F) --top $(TOP) -Wextra
	@echo "lint: passed"

# unit tests
test-unit-%:
	@mkdir -p $(BUILD)/unit/$*
	@echo "unit $*: building"
	@$(VERILATOR) $(VL_SIM_FLAGS) --top-module tb -Mdir $(BUILD)/unit/$* -F dv/unit/$*/tb.f \
	  > $(BUILD)/unit/$*/build.log 2>&1 || { tail -40 $(BUILD)/unit/$*/build.log; exit 1; }
	@echo "unit $*: running"
	@cd $(BUILD)/unit/$* && ./Vtb $(VL_RUN_FLAGS) +seed=$(SEED)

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
