# Alberta-PTW build and test

SHELL := /bin/bash
BUILD ?= build
SEED ?= 1
UNIT ?=
TEST ?=
ARGS ?=
SIM_DEFINES ?=
VL_JOBS ?= 0

include tools/tools.mk

VERILATOR ?= verilator
SLANG ?= slang
# The top-level build optimizes the Verilator library, whose coverage calls cost about a second
# in every run. Unit testbenches run for seconds, so their builds are not optimized at all.
VL_SIM_FLAGS = --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl/include -Isw/include $(addprefix -D,$(SIM_DEFINES))
VL_TOP_FLAGS = --x-initial unique --x-assign unique -Wno-TIMESCALEMOD -j $(VL_JOBS) --output-groups 0 -CFLAGS -I$(CURDIR)/dv/model -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O2"
VL_LINT_FLAGS = --lint-only -Wall -Irtl/include rtl/lint_waivers.vlt
VL_COV_FLAGS = --coverage-line --coverage-user dv/coverage/alb_coverage.vlt dv/coverage/alb_cov_fatal.cpp -CFLAGS -DVL_USER_FATAL
VL_UNIT_COV_FLAGS = -j 4 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
COV_FILE ?= $(BUILD)/vl/coverage.dat

.PHONY: pnr pnr-check gate-sim gate-xstart
.PHONY: all lint test test-long test-reduced coverage elab synth model mutants mutants-equal formal xcheck xcheck-image unit unit-cov unit-cov-build top top-build top-run top-random clean

all: lint test

# Lint every shipped file list
lint:
	@echo "lint: verilator -Wall on rtl/alb.f, with the macro models"
	$(VERILATOR) $(VL_LINT_FLAGS) -f rtl/macro_models/macro_models.f -f rtl/alb.f --top-module alb_top
	@echo "lint: slang on rtl/alb.f, with the macro models"
	$(SLANG) -q -Irtl/include -f rtl/macro_models/macro_models.f -f rtl/alb.f --top alb_top
	@echo "lint: clean"

# Run every unit and top-level test
test:
	bash dv/scripts/regress.sh

# Run the top-level runs marked long, in both simulators
test-long:
	bash dv/scripts/regress.sh --long

# Run the walk cache's and walk engine's unit tests and the runs of dv/tests/cases/reduced.txt
# at the reduced parameter set of the layout, in both simulators
test-reduced:
	bash dv/scripts/regress.sh --reduced

# Measure line, branch and cover-point coverage over the same runs
coverage:
	bash dv/scripts/regress.sh --coverage

# Check the elaborated design
elab:
	@echo "elab: latch, loop and driver check of alb_top"
	$(call elab_check)

# Synthesize the full top at the stated clock
synth:
	mkdir -p $(BUILD)/synth
	$(call synth_top,$(BUILD)/synth)

# Run the planted-fault table against the unit tests
mutants:
	bash dv/mutants/run.sh

# Prove the rows of the planted-fault table that are marked equivalent
mutants-equal:
	bash dv/mutants/run.sh --prove $$(awk -F'\t' '$$7 ~ /^equivalent/ { print $$1 }' dv/mutants/mutants.tsv)

# Prove the properties of dv/formal
formal:
	bash dv/formal/run.sh

# Cross-check the Sv39 and Sv48 table image on QEMU
xcheck:
	BUILD=$(BUILD) bash dv/xcheck/run.sh

# Write the cross-check table image that the top-level xcheck runs load
xcheck-image:
	BUILD=$(BUILD) bash dv/xcheck/run.sh image

# Check the protocol models
model:
	$(MAKE) -C model check

# One unit test: make unit UNIT=name [SEED=n]
unit:
ifeq ($(SIM),verilator)
	mkdir -p $(BUILD)/vl
	$(VERILATOR) $(VL_SIM_FLAGS) -f dv/unit/$(UNIT)/files.f --top-module tb_$(UNIT) -Mdir $(BUILD)/vl/unit_$(UNIT) -o sim > $(BUILD)/vl_unit_$(UNIT).log
	$(BUILD)/vl/unit_$(UNIT)/sim +SEED=$(SEED)
else
	$(call sim_unit_$(SIM),$(UNIT),$(SEED))
endif

# Build one unit testbench with coverage: make unit-cov-build UNIT=name
unit-cov-build:
	mkdir -p $(BUILD)/cov
	$(VERILATOR) $(VL_SIM_FLAGS) $(VL_COV_FLAGS) $(VL_UNIT_COV_FLAGS) -f dv/unit/$(UNIT)/files.f --top-module tb_$(UNIT) -Mdir $(BUILD)/cov/unit_$(UNIT) -o sim > $(BUILD)/cov/unit_$(UNIT).log

# One unit test built with coverage: make unit-cov UNIT=name [SEED=n] [COV_FILE=path]
unit-cov: unit-cov-build
	mkdir -p $(dir $(COV_FILE))
	$(BUILD)/cov/unit_$(UNIT)/sim +SEED=$(SEED) +verilator+coverage+file+$(COV_FILE)

# One top-level test: make top TEST=name [SEED=n] [ARGS=+PLUSARGS]
top:
ifeq ($(SIM),verilator)
	$(vl_top_build)
	$(BUILD)/vl/top/sim +TEST=$(TEST) +SEED=$(SEED) +verilator+seed+$(SEED) +verilator+coverage+file+$(COV_FILE) $(ARGS)
else
	$(call sim_top_$(SIM),$(TEST),$(SEED),$(ARGS))
endif

# Build the top-level testbench once for Verilator runs, with coverage counters. A second build
# waits for one in progress and then finds nothing to do, so that test and coverage share one.
define vl_top_build
	mkdir -p $(BUILD)/vl
	exec 9>$(BUILD)/vl/top.lock && flock 9 && MAKEFILES=$(CURDIR)/dv/scripts/vl_top.mk $(VERILATOR) $(VL_SIM_FLAGS) $(VL_TOP_FLAGS) $(VL_COV_FLAGS) -f rtl/alb.f -f dv/tb/files.f dv/model/alb_model.c --top-module tb -Mdir $(BUILD)/vl/top -o sim > $(BUILD)/vl_top.log
endef

top-build:
	$(vl_top_build)

# One top-level test on the Verilator build made by top-build
top-run:
	$(BUILD)/vl/top/sim +TEST=$(TEST) +SEED=$(SEED) +verilator+seed+$(SEED) +verilator+coverage+file+$(COV_FILE) $(ARGS)

# One top-level test from a random start state
top-random:
ifeq ($(SIM),verilator)
	$(BUILD)/vl/top/sim +TEST=$(TEST) +SEED=$(SEED) +verilator+seed+$(SEED) +verilator+coverage+file+$(COV_FILE) +verilator+rand+reset+2 $(ARGS)
else
	$(call sim_top_$(SIM)_random,$(TEST),$(SEED),$(ARGS))
endif

# Lay out each unit of PNR_UNITS, prove it and check its reports (make -j2 pnr runs two at once)
PNR_UNITS ?= intake snoop regs faultq cmdq axi_master ctx_cache line_buf pending
pnr: $(addprefix pnr-,$(PNR_UNITS))
	$(MAKE) --no-print-directory pnr-check

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	$(call pnr_unit,$*)

# Check the layout reports of every unit of PNR_UNITS
pnr-check:
	python3 syn/pnr/check_layout.py $(BUILD)/pnr/flow $(PNR_UNITS)

# Run one short top-level test on the synthesized netlist of the block (after make synth)
GATE_TEST ?= smoke
gate-sim:
	@test -f $(GATE_NETLIST) || { echo "gate-sim: $(GATE_NETLIST) missing, run make synth"; exit 1; }
	$(call gate_sim_top,$(GATE_TEST),$(SEED))

# Reset the synthesized netlist from unknown values and check its handshake and interrupt outputs
gate-xstart:
	@test -f $(GATE_NETLIST) || { echo "gate-xstart: $(GATE_NETLIST) missing, run make synth"; exit 1; }
	$(call gate_xstart)

clean:
	rm -rf $(BUILD)
