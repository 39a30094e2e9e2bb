# Layout flow commands: unit synthesis, place and route, equivalence of the routed netlist

FLOW_HOME ?= /opt/orfs/flow
PNR_BUILD ?= $(CURDIR)/$(BUILD)/pnr
PNR_CONFIG ?= $(CURDIR)/syn/pnr/config.mk
PNR_CORES ?= 2
PNR_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_MACRO_LIBS = $(foreach macro,$(shell cat syn/pnr/macros.txt),$(PNR_LIB_DIR)/$(macro).lib)
PNR_STD_LIBS = $(addprefix $(PNR_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib)
PNR_RESULTS = $(PNR_BUILD)/flow/results/asap7/alb_$(1)/base

# Units laid out at the reduced parameter set, and the define that selects it
PNR_REDUCED_UNITS = $(shell cat syn/pnr/reduced_units.txt)
PNR_DEFINES = $(if $(filter $(1),$(PNR_REDUCED_UNITS)),ALB_LAYOUT_REDUCED,-)

# Run the stock flow on one unit: $(1) unit, $(2) flow target. The flow runs its steps one at a
# time, because under make -j2 pnr its floorplan copy step found no rule for its own input.
define pnr_flow
	$(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) PNR_UNIT=$(1) \
	  PNR_NETLIST_DIR=$(PNR_BUILD)/synth WORK_HOME=$(PNR_BUILD)/flow \
	  OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) $(2)
endef

# Synthesize, lay out and prove one unit: $(1) unit
define pnr_unit
	@echo "pnr: synthesis of alb_$(1)"
	mkdir -p $(PNR_BUILD)/synth $(PNR_BUILD)/logs
	@echo "pnr: defines of alb_$(1): $(call PNR_DEFINES,$(1))"
	$(GATESYN) tools/pnr_synth.tcl alb_$(1) $(PNR_BUILD)/synth $(call PNR_DEFINES,$(1)) $(PNR_MACRO_LIBS) > $(PNR_BUILD)/logs/alb_$(1)_synth.log 2>&1
	grep -h "FLOW-040" $(PNR_BUILD)/logs/alb_$(1)_synth.log
	@echo "pnr: layout of alb_$(1), log in $(PNR_BUILD)/logs/alb_$(1)_flow.log"
	rm -rf $(foreach kind,logs objects reports results,$(PNR_BUILD)/flow/$(kind)/asap7/alb_$(1))
	$(call pnr_flow,$(1),finish) > $(PNR_BUILD)/logs/alb_$(1)_flow.log 2>&1
	@echo "pnr: equivalence of the routed alb_$(1)"
	$(call pnr_equal,$(1))
endef

# Prove the routed netlist of one unit equal to its RTL: $(1) unit
define pnr_equal
	rm -rf $(PNR_BUILD)/eq/alb_$(1) && mkdir -p $(PNR_BUILD)/eq/alb_$(1)/in
	$(GATESYN) ref --top alb_$(1) $(addprefix --lib ,$(PNR_STD_LIBS) $(PNR_MACRO_LIBS)) --ignore-assertions \
	  $(addprefix -D ,$(subst $(comma), ,$(filter-out -,$(call PNR_DEFINES,$(1))))) \
	  -I rtl/include -f rtl/alb.f -o $(PNR_BUILD)/eq/alb_$(1)/in/ref.v > $(PNR_BUILD)/logs/alb_$(1)_ref.log 2>&1
	cp $(call PNR_RESULTS,$(1))/6_final.v $(PNR_BUILD)/eq/alb_$(1)/in/net.v
	cp -r $(PNR_BUILD)/synth/alb_$(1)_stages $(PNR_BUILD)/eq/alb_$(1)/in/stages
	printf '%s\n' "input_paths:" \
	  "  - ['in/ref.v', 'in/ref.v.boxes']" \
	  "  - ['in/net.v', 'in/ref.v.boxes']" \
	  "verilog_design1_top: 'alb_$(1)'" \
	  "verilog_design2_top: 'alb_$(1)'" \
	  "liberty_files: [$(subst $(space),$(comma) ,$(strip $(PNR_STD_LIBS) $(PNR_MACRO_LIBS)))]" \
	  "mode: replace" \
	  "golden_x: free" \
	  "coarse_cells: true" \
	  "clock: ['clk']" \
	  "hints: ['in/stages']" \
	  "report_json: 'report.json'" \
	  "threads: $(PNR_CORES)" \
	  "budget_wall_s: 3600" > $(PNR_BUILD)/eq/alb_$(1)/job.yaml
	cd $(PNR_BUILD)/eq/alb_$(1) && $(EQCHECK) --config job.yaml > $(PNR_BUILD)/logs/alb_$(1)_eq.log 2>&1; \
	  status=$$?; tail -3 $(PNR_BUILD)/logs/alb_$(1)_eq.log; \
	  if [ $$status -ne 0 ]; then echo "pnr: alb_$(1) routed netlist NOT proved equal (exit $$status)"; exit 1; fi
	@echo "pnr: alb_$(1) routed netlist proved equal to the RTL"
endef

comma := ,
space := $(subst ,, )

# Gate-level runs of the synthesized block, cells from the kit's models without timing
GATE_NETLIST ?= $(BUILD)/synth/alb_top_synth.v
GATE_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# Run a top-level test on the netlist: $(1) test name, $(2) seed
define gate_sim_top
	$(POPPY) sim -Irtl/include -f syn/gate/tb.f -f rtl/macro_models/macro_models.f $(GATE_NETLIST) $(GATE_CELL_MODELS) dv/model/alb_model.c --top tb -nospecify --seed $(2) +TEST=$(1) +SEED=$(2)
endef

# Reset the netlist from unknown register values and check its control outputs
define gate_xstart
	$(POPPY) sim -Irtl/include -f rtl/macro_models/macro_models.f $(GATE_NETLIST) $(GATE_CELL_MODELS) syn/gate/alb_xstart_tb.sv --top alb_xstart_tb -nospecify --seed 1
endef
