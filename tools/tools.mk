# Commands of the team's simulator (Poppy) and synthesis tool (gatesyn)

SIM_CACHE ?= $(abspath $(BUILD))/simcache

SIM_TOP = poppy sim --cache $(SIM_CACHE) -f $(MACRO_LIST) -f $(RTL_LIST) -f $(DV_LIST) --top fel_tb
SIM_UNIT = poppy sim --cache $(SIM_CACHE)

# Synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets.
# The macro simulation models are trusted library cells here.
ELAB = gatesyn lint --top $(TOP) --rules chip --no-latches $(addprefix --ours ,$(shell cat $(MACRO_LIST) 2>/dev/null)) -f $(RTL_LIST)

# Full-size synthesis at the slow corner (gatesyn), with the SRAM macros' Liberty models last
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS := \
  $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/fakeram7_2048x39.lib \
  $(ASAP7_LIB)/fakeregfile_128x64.lib
# The script (tools/synth.tcl) also writes the estimate's latest paths of each kind (fel_l2.estimate)
# and why register bits have no flip-flop (fel_l2.removed). SYNTH_FIGURES replaces figures of the
# layout estimate. By default we build for a period 100 ps short of the clock (aim 0.946) while the
# report still times against the clock, because gatesyn otherwise trades every spare picosecond for
# area and leaves nothing for the wires and clock tree of the layout. SYNTH_FIGURES= builds at the
# clock itself.
SYNTH_FIGURES ?= aim 0.946
SYNTH = SYNTH_FIGURES='$(SYNTH_FIGURES)' gatesyn tools/synth.tcl $(TOP) $(BUILD)/synth $(JOBS) \
  syn/fel_l2.sdc $(RTL_LIST) $(SYNTH_LIBS)

# The same testbench with every register of the slice starting from a random value
SIM_TOP_RANDOM_START = $(SIM_TOP) --two-state=random:7 --two-state-module fel_l2
