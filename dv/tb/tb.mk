# Top-level testbench: one build, one run per dv/tests/NAME.test

TB_BUILD ?= $(BUILD)/tb
TB_MODEL_C := $(filter-out %_selftest.c,$(wildcard $(ROOT)/dv/model/*.c))
# The unit checkers bind themselves into the units. Their assertions report with $$error, which
# stops the run at the first failure because no error limit is given.
TB_CHECKERS_F := rtl/sam_checkers.f
TB_SOURCES := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/tb.f dv/unit/buf/sam_buf_words.svh dv/checkers/*.sv dv/model/*.c dv/model/*.h dv/model/*.sv) \
  $(wildcard rtl/*/*.sv rtl/*/models/*.sv include/*) $(RTL_F) $(MODELS_F) $(wildcard $(TB_CHECKERS_F)) \
  Makefile dv/tb/tb.mk
# unit folders as libraries, so a submodule missing from the file list is still found
TB_LIBS := $(addprefix -y ,$(filter-out rtl/pkg/ rtl/if/ rtl/top/,$(sort $(dir $(wildcard rtl/*/*.sv)))))
TB_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# The top-level model compiles for size, unlike the unit builds. A 14-block stream then takes
# about a sixth less CPU time than at -O1 (-O2 gains nothing) for about a third more compile
# time, which the top-level runs repay many times over.
TB_CXX_OPT := OPT_FAST=-Os OPT_SLOW=-O0 OPT_GLOBAL=-Os

# tests whose plusargs carry +long run only with LONG=1 or through test-top-long
TOP_TESTS_LONG := $(sort $(basename $(notdir $(shell grep -l -w -e '+long' dv/tests/*.test 2>/dev/null))))
ifneq ($(LONG),1)
TOP_TESTS := $(filter-out $(TOP_TESTS_LONG),$(TOP_TESTS))
endif

.PHONY: tb-build test-top-long
.PRECIOUS: $(TB_BUILD)/Vtb

tb-build: $(TB_BUILD)/Vtb

# The coverage build serves every top-level test. Verilating without --build lets the C++
# compile join the job server of a calling make.
$(TB_BUILD)/Vtb: $(TB_SOURCES)
	@mkdir -p $(TB_BUILD)
	@echo "tb: building"
	@date +%s > $(TB_BUILD)/build.start
	@$(VERILATOR) $(VL_FLAGS) $(VL_COV_FLAGS) --top-module tb -Mdir $(TB_BUILD) \
	  $(TB_LIBS) -f $(RTL_F) -f $(MODELS_F) $(addprefix -f ,$(wildcard $(TB_CHECKERS_F))) -F dv/tb/tb.f \
	  $(TB_MODEL_C) > $(TB_BUILD)/build.log 2>&1 || { tail -40 $(TB_BUILD)/build.log; exit 1; }
	@$(MAKE) --no-print-directory -C $(TB_BUILD) -f Vtb.mk $(SIM_MAKE_JOBS) $(TB_CXX_OPT) \
	  >> $(TB_BUILD)/build.log 2>&1 || { tail -40 $(TB_BUILD)/build.log; exit 1; }
	@touch $@
	@echo "tb: built in $$(($$(date +%s) - $$(cat $(TB_BUILD)/build.start))) s"

# Run one top-level test into COV_DATA, as unit_run does. A second argument names an extra
# coverage file and log for a test that runs twice, and a third adds plusargs.
define top_run
mkdir -p $(COV_DATA) $(COV_TIMES); \
rm -f $(COV_DATA)/top-$1$2.rc; \
start=$$(date +%s); \
(cd $(TB_BUILD) && ./Vtb $(TB_RUN_FLAGS) +test=$1$(if $2,0) $$(cat $(ROOT)/dv/tests/$1.test) $3 \
  +verilator+coverage+file+$(COV_DATA)/top-$1$2.dat) 2>&1 | tee $(COV_DATA)/top-$1$2.log; \
status=$${PIPESTATUS[0]}; \
echo $$status > $(COV_DATA)/top-$1$2.rc; \
echo $$(($$(date +%s) - start)) > $(COV_TIMES)/top-$1$2; \
exit $$status
endef

# One stream run twice, with retention off and then on; the second run compares every block that
# neither run combined with the descriptor of the first.
RETAINSAME_TESTS := retainsame retainsame16 retainsamedrop

$(addprefix test-top-,$(RETAINSAME_TESTS)): test-top-%: $(TB_BUILD)/Vtb
	@echo "top $*: running with RETAIN.ENABLE 0"
	@$(call top_run,$*,.first,+retain=0 +desc_log=$*0.desc)
	@echo "top $*: running with RETAIN.ENABLE 1"
	@$(call top_run,$*,,+retain=1 +desc_compare=$*0.desc)

# One stream run twice, with ACCUM.ENABLE 1 and then 0; the second run compares every descriptor,
# less ACCUMULATED, and the digest of every drained block with the first.
ACCSAME_TESTS := accsame accsame16

$(addprefix test-top-,$(ACCSAME_TESTS)): test-top-%: $(TB_BUILD)/Vtb
	@echo "top $*: running with ACCUM.ENABLE 1"
	@$(call top_run,$*,.first,+accum=1 +desc_log=$*1.desc)
	@echo "top $*: running with ACCUM.ENABLE 0"
	@$(call top_run,$*,,+accum=0 +desc_compare=$*1.desc)

# The line-rate streams with ACCUM.ENABLE 0, for the figures of the syndrome pass path
ACCUM_OFF_TESTS := throughput linerate flagthroughput concurrent syncloss

$(addprefix test-top-,$(addsuffix 0,$(ACCUM_OFF_TESTS))): test-top-%0: $(TB_BUILD)/Vtb
	@echo "top $*: running with ACCUM.ENABLE 0"
	@$(call top_run,$*,.accum0,+accum=0)

test-top-%: $(TB_BUILD)/Vtb
	@test -f dv/tests/$*.test || { echo "no test dv/tests/$*.test"; exit 1; }
	@echo "top $*: running"
	@$(call top_run,$*)

test-top-long:
	@bash scripts/run_tests.sh top $(TOP_TESTS_LONG)
