# Tool commands for simulation, elaboration check, synthesis and equivalence

POPPY ?= poppy
GATESYN ?= gatesyn
EQCHECK ?= eqcheck
LAYPNR ?= laypnr

# Simulator of the test target
SIM ?= poppy

# Macros of the simulated design, from SIM_DEFINES
POPPY_DEFINES = $(addprefix -D,$(SIM_DEFINES))

# Run each simulation on one thread. The regression runs its jobs in parallel already, and the
# simulator's own threads took about a third more CPU time for the same output.
POPPY_THREADS = --threads 1 --build-threads 1

include tools/pnr.mk

# Run a unit test: $(1) unit name, $(2) seed
define sim_unit_poppy
	$(POPPY) sim $(POPPY_THREADS) -Irtl/include -Isw/include $(POPPY_DEFINES) -f dv/unit/$(1)/files.f --top tb_$(1) --seed $(2) +SEED=$(2)
endef

# Run a top-level test: $(1) test name, $(2) seed, $(3) extra plusargs
define sim_top_poppy
	$(POPPY) sim $(POPPY_THREADS) -Irtl/include $(POPPY_DEFINES) -f rtl/alb.f -f dv/tb/files.f dv/model/alb_model.c --top tb --seed $(2) +TEST=$(1) +SEED=$(2) $(3)
endef

# Run a top-level test from a random start state of the design
define sim_top_poppy_random
	$(POPPY) sim $(POPPY_THREADS) -Irtl/include $(POPPY_DEFINES) -f rtl/alb.f -f dv/tb/files.f dv/model/alb_model.c --top tb --seed $(2) --two-state=random:$(2) --two-state-module alb_top +TEST=$(1) +SEED=$(2) $(3)
endef

# Macro models, read as trusted files by the elaboration check, with the macros as black boxes
MACRO_MODELS := $(shell grep -v '^\s*$$' rtl/macro_models/macro_models.f)
MACRO_NAMES := $(basename $(notdir $(filter rtl/macro_models/fake%,$(MACRO_MODELS))))

# Check the design for latches, loops, undriven and multiply driven nets
define elab_check
	$(GATESYN) lint --top alb_top --rules chip --no-latches -I rtl/include $(addprefix --ours ,$(MACRO_MODELS)) $(addprefix --blackbox ,$(MACRO_NAMES)) -f rtl/alb.f
endef

# Synthesize the top to the slow-corner library, then sum cells and area per unit, macros apart
define synth_top
	$(GATESYN) tools/synth.tcl $(1)
	python3 tools/synth_units.py $(1)/alb_top_cells.rpt $(1)/alb_top_synth.v > $(1)/alb_top_units.rpt
	cat $(1)/alb_top_units.rpt
endef

tools-versions:
	@$(GATESYN) --version
	@$(POPPY) --version 2>&1 | head -1
	@$(EQCHECK) --version 2>&1 | head -1
	@$(LAYPNR) -version 2>&1 | head -1

# Fail when a tool of the flow is missing
tools-check:
	@for tool in $(POPPY) $(GATESYN); do command -v $$tool >/dev/null || { echo "tools: $$tool not found"; exit 1; }; done
