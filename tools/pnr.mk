# Release flow commands: synthesis (gatesyn), layout (laypnr under the OpenROAD flow scripts),
# equivalence of the routed netlist (eqcheck) and the gate-level test (Poppy)

PNR_BUILD = $(abspath $(BUILD))/pnr
PNR_CONFIG = $(abspath syn/pnr/config.mk)
PNR_CORES ?= 5
PNR_NETLIST = $(PNR_BUILD)/synth/fel_l2.v
PNR_EQ_DIR = $(PNR_BUILD)/equivalence
PNR_FLOW_RESULTS = $(PNR_BUILD)/flow/results/asap7/fel_l2/base
PNR_FLOW_REPORTS = $(PNR_BUILD)/flow/reports/asap7/fel_l2/base
PNR_FLOW_LOGS = $(PNR_BUILD)/flow/logs/asap7/fel_l2/base

# Synthesis for layout with the figures of make synth (SYNTH_FIGURES, a period 100 ps short of the
# clock by default, so the layout keeps some margin for wires), with its inner stages kept as hints
# for eqcheck
PNR_SYNTH = gatesyn --top $(TOP) $(addprefix --lib ,$(SYNTH_LIBS)) --sdc syn/fel_l2.sdc --same-polarity \
  $(if $(SYNTH_FIGURES),--figures '$(SYNTH_FIGURES)') \
  --threads $(PNR_CORES) --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --stages $(PNR_EQ_DIR)/in/stages --stat $(PNR_BUILD)/synth/fel_l2.stat -o $(PNR_NETLIST) -f $(RTL_LIST)

# The stock flow on laypnr. PNR_FLOW_ARGS passes more, such as -o with the synthesis results to
# redo the layout alone.
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) WORK_HOME=$(PNR_BUILD)/flow \
  OPENROAD_EXE=/usr/local/bin/laypnr SYNTH_NETLIST_FILES=$(PNR_NETLIST) NUM_CORES=$(PNR_CORES) $(PNR_FLOW_ARGS)

# Gate-level test of the synthesized netlist from unknown register values, with the kit's cell
# models (timing off) and the macros' simulation models
PNR_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
PNR_GATE_TEST ?= test_hit_latency
PNR_GATE_SEED ?= 7
PNR_RTL_PACKAGES = $(filter %_pkg.sv,$(shell cat $(RTL_LIST)))
PNR_GATE_SIM = poppy sim --cache $(SIM_CACHE) -nospecify +define+FEL_GATE_LEVEL $(PNR_CELL_MODELS) \
  $(PNR_RTL_PACKAGES) -f $(MACRO_LIST) $(PNR_NETLIST) -f $(DV_LIST) --top fel_tb --seed $(PNR_GATE_SEED) \
  +TEST=$(PNR_GATE_TEST) +SEED=$(PNR_GATE_SEED)

# Equivalence of the routed netlist against the RTL (eqcheck). eqcheck refuses inputs in its
# working folder, so they lie one folder below it. golden_x is free, so an unknown of the
# reference is a free input that the netlist must match for every value. The reference's only
# unknowns are the default inputs of the multiplexers in front of registers with a hold arm
# (if chains without a final else, case defaults that keep the value): gatesyn ref turns the
# hold into a load enable that is off whenever no select of the multiplexer is on.
PNR_LIB_LIST = $(subst $(eval) ,$(comma) ,$(foreach lib,$(SYNTH_LIBS),'$(lib)'))
comma := ,
PNR_REFERENCE = gatesyn ref --top $(TOP) $(addprefix --lib ,$(SYNTH_LIBS)) -o $(PNR_EQ_DIR)/in/ref.v \
  --findings $(PNR_EQ_DIR)/in/findings.txt -f $(RTL_LIST)
PNR_EQ_BUDGET ?= 3000
define PNR_EQ_JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: '$(TOP)'
verilog_design2_top: '$(TOP)'
liberty_files: [$(PNR_LIB_LIST)]
mode: replace
golden_x: free
coarse_cells: true
clock: ['i_clk']
hints: ['in/stages']
budget_wall_s: $(PNR_EQ_BUDGET)
threads: $(PNR_CORES)
report_json: 'report.json'
log_file: 'equivalence.log'
endef
export PNR_EQ_JOB
PNR_EQUIVALENCE = cd $(PNR_EQ_DIR) && eqcheck --config job.yaml
