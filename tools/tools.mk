# Elaboration, synthesis, layout and equivalence targets

GATESYN ?= gatesyn
LAYPNR ?= laypnr
EQCHECK ?= eqcheck
POPPY ?= poppy

ELAB_DIR := $(BUILD)/elab
SYNTH_DIR := $(BUILD)/synth
PNR_DIR := $(BUILD)/pnr
SDC := $(ROOT)/syn/constraints.sdc
LAYOUT_CONFIG := $(ROOT)/syn/config.mk

RAM_MACROS := fakeram_256x128 fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39
PNR_UNITS ?= ing dtd buf csyn kes chf row seq out csr enc fmt
EQ_BUDGET_S ?= 7200

# Slow-corner cells, then the macros, whose Liberty files are in ns
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_CELL_LIBS = $(addprefix $(ASAP7_LIB_DIR)/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib)
MACRO_LIBS = $(foreach macro,$(RAM_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

.PHONY: elab synth pnr tools-check gl-test gl-xreset gl-test-write gl-test-mode gl-test-combine gl-test-contexts \
  test-sim-assert

# whole-design lint for latches, loops and bad drivers
elab:
	@bash tools/elab.sh $(TOP) $(ELAB_DIR) $(RTL_F) $(MODELS_F) $(RAM_MACROS)

tools-check:
	@for tool in $(GATESYN) $(LAYPNR) $(EQCHECK); do \
	  command -v $$tool >/dev/null || { echo "tools: $$tool is not on PATH"; exit 1; }; \
	done
	@test -n "$(FLOW_HOME)" -a -d "$(FLOW_HOME)/platforms/asap7" || \
	  { echo "tools: set FLOW_HOME to the OpenROAD-flow-scripts flow folder"; exit 1; }

# full-design synthesis at the slow corner
synth: tools-check
	@echo "synth: $(TOP) into $(SYNTH_DIR)"
	@bash tools/synth.sh $(TOP) $(SYNTH_DIR) $(JOBS) "$(SLOW_CELL_LIBS) $(MACRO_LIBS)" "$(SYNTH_DONT_USE)" \
	  $(SDC) $(RTL_F)

# one unit alone, top sam_<unit>
synth-unit-%: tools-check
	@echo "synth: sam_$* into $(SYNTH_DIR)/$*"
	@bash tools/synth.sh sam_$* $(SYNTH_DIR)/$* $(JOBS) "$(SLOW_CELL_LIBS) $(MACRO_LIBS)" "$(SYNTH_DONT_USE)" \
	  $(SDC) $(RTL_F)

# Layout of each unit in PNR_UNITS with its routed netlist against the RTL, then the
# whole-design netlist in one top-level test and through reset from unknown registers. Every
# step runs even after one fails, and the target fails if any did.
pnr: tools-check
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit-$$unit || failed="$$failed pnr-unit-$$unit"; \
	done; \
	for step in gl-test gl-xreset; do \
	  $(MAKE) --no-print-directory $$step || failed="$$failed $$step"; \
	done; \
	for unit in $(PNR_UNITS); do \
	  verdict=$$(awk '$$1 == "verdict" {$$1 = ""; print substr($$0, 2)}' \
	    $(PNR_DIR)/$$unit/report.txt 2>/dev/null); \
	  echo "pnr: $$unit $${verdict:-FAILED: no report}"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: FAILED:$$failed"; exit 1; fi; \
	echo "pnr: passed, $(words $(PNR_UNITS)) units, gl-test and gl-xreset"

# Clock tree options of a unit's layout, the flow's own where none is given. A port keeps one
# reference clock, so the spread of the clocks behind it is added to its setup or hold check. The
# buffer's client ports each reach many macros, and ingest's feed-through ports sit between
# registers that a free tree spreads over 200 ps, so both trees bound their skew.
PNR_CTS_BOUNDED := -sink_clustering_enable -repair_clock_nets -max_skew 60
PNR_CTS_ARGS_buf := $(PNR_CTS_BOUNDED)
PNR_CTS_ARGS_ing := $(PNR_CTS_BOUNDED)

pnr-unit-%: synth-unit-%
	@CTS_ARGS="$(PNR_CTS_ARGS_$*)" bash tools/pnr.sh $* sam_$* $(SYNTH_DIR)/$* $(PNR_DIR)/$* $(LAYOUT_CONFIG) $(JOBS) \
	  "$(SLOW_CELL_LIBS) $(MACRO_LIBS)" $(EQ_BUDGET_S) $(RTL_F)

# the equivalence alone, on the routed netlist of the last layout and its synthesis stages
EQ_NETLIST ?= $(PNR_DIR)/$*/results/asap7/sam_$*/base/6_final.v
EQ_STAGES ?= $(SYNTH_DIR)/$*/stages
eq-unit-%: tools-check
	@bash tools/eq.sh $* sam_$* $(EQ_NETLIST) $(EQ_STAGES) $(PNR_DIR)/$*/eq-alone $(JOBS) $(EQ_BUDGET_S) \
	  "$(SLOW_CELL_LIBS) $(MACRO_LIBS)" $(RTL_F)

# the last layout of a unit timed again against the current constraints, at both corners
STA_LAYOUT ?= $(PNR_DIR)/$*
STA_DIR := $(BUILD)/sta
sta-unit-%: tools-check
	@bash tools/sta.sh $* sam_$* $(STA_LAYOUT) $(STA_DIR)/$* $(LAYOUT_CONFIG) $(SDC) $(JOBS)

# Gate-level runs of the whole-design netlist, outside CI
GL_DIR := $(BUILD)/gl
GL_NETLIST := $(SYNTH_DIR)/$(TOP).v
GL_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_WRAPPER := dv/gl/sam_top.sv
GL_TEST ?= clean
GL_BLOCKS ?= 2
GL_SEED ?= 1
GL_XRESET_ARGS ?= +seed=5 +blocks=0 +regs +hout_ready=100 +sts_ready=100
GL_WRITE_TEST ?= wrewrite
GL_WRITE_BLOCKS ?= 2
GL_MODE_TEST ?= wmode
GL_MODE_BLOCKS ?= 2
GL_COMBINE_TEST ?= undecodedcombine
GL_COMBINE_BLOCKS ?= 2
GL_CONTEXTS_TEST ?= ctxdead4
GL_CONTEXTS_BLOCKS ?= 4
GL_LISTS = $(GL_WRAPPER) $(RTL_F) $(MODELS_F) rtl/sam_checkers.f dv/tb/tb.f dv/model $(GL_SEED)

# netlist again only when the design or the synthesis settings change
$(GL_NETLIST): $(filter %.sv %.v,$(shell cat $(RTL_F) 2>/dev/null)) $(RTL_F) $(SDC) tools/synth.sh tools/synth.tcl
	@$(MAKE) --no-print-directory synth

# one top-level test on the netlist, with a short block count
gl-test: $(GL_NETLIST)
	@test -f dv/tests/$(GL_TEST).test || { echo "gl-test: no test dv/tests/$(GL_TEST).test"; exit 1; }
	@bash tools/gl.sh gl-test $(GL_NETLIST) $(GL_DIR)/test "$(GL_CELL_DIR)" $(TOP) $(GL_LISTS) \
	  +test=gl-$(GL_TEST) $$(sed 's/+blocks=[0-9]*//' dv/tests/$(GL_TEST).test) +blocks=$(GL_BLOCKS)

# write mode: encoder, formatter, verify checker and rewrites
gl-test-write: $(GL_NETLIST)
	@test -f dv/tests/$(GL_WRITE_TEST).test || { echo "gl-test-write: no test dv/tests/$(GL_WRITE_TEST).test"; exit 1; }
	@bash tools/gl.sh gl-test-write $(GL_NETLIST) $(GL_DIR)/$(GL_WRITE_TEST) "$(GL_CELL_DIR)" $(TOP) $(GL_LISTS) \
	  +test=gl-$(GL_WRITE_TEST) $$(sed 's/+blocks=[0-9]*//' dv/tests/$(GL_WRITE_TEST).test) +blocks=$(GL_WRITE_BLOCKS)

# read, write and read again, with the written blocks read back
gl-test-mode: $(GL_NETLIST)
	@test -f dv/tests/$(GL_MODE_TEST).test || { echo "gl-test-mode: no test dv/tests/$(GL_MODE_TEST).test"; exit 1; }
	@bash tools/gl.sh gl-test-mode $(GL_NETLIST) $(GL_DIR)/$(GL_MODE_TEST) "$(GL_CELL_DIR)" $(TOP) $(GL_LISTS) \
	  +test=gl-$(GL_MODE_TEST) $$(sed 's/+blocks=[0-9]*//' dv/tests/$(GL_MODE_TEST).test) +blocks=$(GL_MODE_BLOCKS)

# a failed block retained, armed, read again and combined with its re-read
gl-test-combine: $(GL_NETLIST)
	@test -f dv/tests/$(GL_COMBINE_TEST).test || { echo "gl-test-combine: no test dv/tests/$(GL_COMBINE_TEST).test"; exit 1; }
	@bash tools/gl.sh gl-test-combine $(GL_NETLIST) $(GL_DIR)/$(GL_COMBINE_TEST) "$(GL_CELL_DIR)" $(TOP) $(GL_LISTS) \
	  +test=gl-$(GL_COMBINE_TEST) $$(sed 's/+blocks=[0-9]*//' dv/tests/$(GL_COMBINE_TEST).test) +blocks=$(GL_COMBINE_BLOCKS)

# two blocks decoding at once, one in each context, each matched to the model
gl-test-contexts: $(GL_NETLIST)
	@test -f dv/tests/$(GL_CONTEXTS_TEST).test || { echo "gl-test-contexts: no test dv/tests/$(GL_CONTEXTS_TEST).test"; exit 1; }
	@bash tools/gl.sh gl-test-contexts $(GL_NETLIST) $(GL_DIR)/$(GL_CONTEXTS_TEST) "$(GL_CELL_DIR)" $(TOP) $(GL_LISTS) \
	  +test=gl-$(GL_CONTEXTS_TEST) $$(sed 's/+blocks=[0-9]*//' dv/tests/$(GL_CONTEXTS_TEST).test) +blocks=$(GL_CONTEXTS_BLOCKS)

# the netlist from unknown registers through reset, with the register checks and no traffic
gl-xreset: $(GL_NETLIST)
	@bash tools/gl.sh gl-xreset $(GL_NETLIST) $(GL_DIR)/xreset "$(GL_CELL_DIR)" $(TOP) $(GL_LISTS) \
	  +test=gl-xreset $(GL_XRESET_ARGS)

# Top-level tests on the RTL in Poppy with every bound checker and the C model, each in
# four states from unknown registers and with the design in two states from a random
# start. The sources come from the file lists and the unit folders, as in the Verilator
# build. A run listed in doc/known_issues.rst as sim/NAME does not fail the target when its
# entry names each of its failures.
SIM_ASSERT_DIR := $(BUILD)/sim-assert
SIM_ASSERT_TESTS ?= clean corrections dead4 wrewrite rewrite wmode randinit
SIM_ASSERT_LISTS = $(RTL_F) $(MODELS_F) $(wildcard $(TB_CHECKERS_F))

test-sim-assert:
	@command -v $(POPPY) >/dev/null || { echo "tools: $(POPPY) is not on PATH"; exit 1; }
	@JOBS=$(JOBS) SEED=$(SEED) POPPY=$(POPPY) bash tools/sim_assert.sh $(SIM_ASSERT_DIR) $(TOP) dv/model dv/tb/tb.f \
	  "$(TB_LIBS) -y rtl/ram/models" "$(SIM_ASSERT_TESTS)" $(SIM_ASSERT_LISTS)

-include formal/formal.mk
