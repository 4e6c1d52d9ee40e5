# Samarinda-ECC layout configuration

LAYOUT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# Design, one unit at a time
UNIT ?= kes
export PLATFORM = asap7
export DESIGN_NAME ?= sam_$(UNIT)
export DESIGN_NICKNAME = $(DESIGN_NAME)
export VERILOG_FILES ?= $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(LAYOUT_DIR)/constraints.sdc

# Macros found in the netlist
MACROS ?=
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.55
export TNS_END_PERCENT = 100

# The 2048 x 39 macros of ingest (row status) and the formatter (retry table) are
# 167 um tall, so those units get a tall core
ifneq ($(filter $(UNIT),ing fmt),)
export CORE_UTILIZATION = 30
export CORE_ASPECT_RATIO = 2
endif

# The port delays count from the built clock tree, so the clock tree step's own repair waits
# until the hook has moved them
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(LAYOUT_DIR)/cts_post.tcl

# The flag store macros of the syndrome store need 50 ps of hold on their write data, and
# detailed routing takes back up to 10 ps of what the hold repair after global routing left.
# The store's feed-through from the flag table's busy slots to its flag request has about 250 ps
# between the two arrivals, so its repair aims 25 ps past the clock.
ifeq ($(UNIT),csyn)
export HOLD_SLACK_MARGIN = 10
export SETUP_SLACK_MARGIN = 25
endif

# The reset net is buffered only at placement, so it stays untimed in the floorplan step.
export PRE_FLOORPLAN_TCL = $(LAYOUT_DIR)/floorplan_pre.tcl
export POST_FLOORPLAN_TCL = $(LAYOUT_DIR)/floorplan_post.tcl
