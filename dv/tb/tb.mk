# Top-level testbench: one build, one run per dv/tests/NAME.test

TB_BUILD ?= $(BUILD)/tb
TB_MODEL_C := $(filter-out %_selftest.c,$(wildcard $(ROOT)/dv/model/*.c))
# The unit checkers bind themselves into the units. Their assertions report with $$error, which
# stops the run at the first failure because no error limit is given.
TB_CHECKERS_F := rtl/sam_checkers.f
TB_SOURCES := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/tb.f dv/checkers/*.sv dv/model/*.c dv/model/*.h dv/model/*.sv) \
  $(wildcard rtl/*/*.sv rtl/*/models/*.sv) $(RTL_F) $(MODELS_F) $(wildcard $(TB_CHECKERS_F))
# unit folders as libraries, so a submodule missing from the file list is still found
TB_LIBS := $(addprefix -y ,$(filter-out rtl/pkg/ rtl/if/ rtl/top/,$(sort $(dir $(wildcard rtl/*/*.sv)))))
TB_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# tests whose plusargs carry +long run only with LONG=1 or through test-top-long
TOP_TESTS_LONG := $(sort $(basename $(notdir $(shell grep -l -w -e '+long' dv/tests/*.test 2>/dev/null))))
ifneq ($(LONG),1)
TOP_TESTS := $(filter-out $(TOP_TESTS_LONG),$(TOP_TESTS))
endif

.PHONY: tb-build test-top-long

tb-build: $(TB_BUILD)/Vtb

$(TB_BUILD)/Vtb: $(TB_SOURCES)
	@mkdir -p $(TB_BUILD)
	@echo "tb: building"
	@$(VERILATOR) $(VL_SIM_FLAGS) --top-module tb -Mdir $(TB_BUILD) \
	  $(TB_LIBS) -f $(RTL_F) -f $(MODELS_F) $(addprefix -f ,$(wildcard $(TB_CHECKERS_F))) -F dv/tb/tb.f \
	  $(TB_MODEL_C) -CFLAGS -I$(ROOT)/dv/model \
	  > $(TB_BUILD)/build.log 2>&1 || { tail -40 $(TB_BUILD)/build.log; exit 1; }

# One stream run twice, with retention off and then on; the second run compares every block that
# neither run combined with the descriptor of the first.
RETAINSAME_TESTS := retainsame retainsame16 retainsamedrop

$(addprefix test-top-,$(RETAINSAME_TESTS)): test-top-%: $(TB_BUILD)/Vtb
	@echo "top $*: running with RETAIN.ENABLE 0"
	@cd $(TB_BUILD) && ./Vtb $(TB_RUN_FLAGS) +test=$*0 $$(cat $(ROOT)/dv/tests/$*.test) \
	  +retain=0 +desc_log=$*0.desc
	@echo "top $*: running with RETAIN.ENABLE 1"
	@cd $(TB_BUILD) && ./Vtb $(TB_RUN_FLAGS) +test=$* $$(cat $(ROOT)/dv/tests/$*.test) \
	  +retain=1 +desc_compare=$*0.desc

test-top-%: $(TB_BUILD)/Vtb
	@test -f dv/tests/$*.test || { echo "no test dv/tests/$*.test"; exit 1; }
	@echo "top $*: running"
	@cd $(TB_BUILD) && ./Vtb $(TB_RUN_FLAGS) +test=$* $$(cat $(ROOT)/dv/tests/$*.test)

test-top-long:
	@bash scripts/run_tests.sh top $(TOP_TESTS_LONG)
