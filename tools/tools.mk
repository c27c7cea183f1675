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
SYNTH = gatesyn --top $(TOP) $(addprefix --lib ,$(SYNTH_LIBS)) --sdc syn/fel_l2.sdc --same-polarity \
  --threads $(JOBS) --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --stat $(BUILD)/synth/fel_l2.stat -o $(BUILD)/synth/fel_l2.v -f $(RTL_LIST)

# The same testbench with every register of the slice starting from a random value
SIM_TOP_RANDOM_START = $(SIM_TOP) --two-state=random:7 --two-state-module fel_l2
