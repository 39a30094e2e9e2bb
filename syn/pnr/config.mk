# Layout of one Alberta-PTW unit on ASAP7

ALB_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/../..)
PNR_UNIT ?= intake
PNR_NETLIST_DIR ?= $(ALB_ROOT)/build/pnr/synth

export PLATFORM = asap7
export DESIGN_NAME = alb_$(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST_DIR)/alb_$(PNR_UNIT).v
export SDC_FILE = $(ALB_ROOT)/syn/alb_top.sdc

# Slow and fast corners, the RAM macros at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros of the list
ALB_MACROS := $(shell cat $(ALB_ROOT)/syn/pnr/macros.txt)
export ADDITIONAL_LEFS = $(foreach macro,$(ALB_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ALB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Pack the walk engine tighter, to shorten the wires of its failing paths.
# Repair hold with a margin, because routing took 13 ps from the hold of the
# record's copies of the snoop line without it.
ifeq ($(PNR_UNIT),walk_engine)
export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.65
export HOLD_SLACK_MARGIN = 30
endif

# Pack the pending buffer tighter, to shorten the wires of its paths from the
# registers' page-request limit to the record address
ifeq ($(PNR_UNIT),pending)
export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.65
endif

# Place the walk cache's payload macros by hand, pins facing the core
ifeq ($(PNR_UNIT),walk_cache)
export MACRO_PLACEMENT_TCL = $(ALB_ROOT)/syn/pnr/place_macros.tcl
endif

# Put pins on every track, because several units have more port bits than cells
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Time the reset from clock tree synthesis on
export PRE_CTS_TCL = $(ALB_ROOT)/syn/pnr/time_reset.tcl

# Report slack by corner and the routed state
export POST_FINAL_REPORT_TCL = $(ALB_ROOT)/syn/pnr/final_report.tcl
