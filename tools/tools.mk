# Commands of the team's simulator (Poppy) and synthesis tool (gatesyn)

SIM_CACHE ?= $(BUILD)/simcache

SIM_TOP = poppy sim --cache $(SIM_CACHE) -f $(MACRO_LIST) -f $(RTL_LIST) -f $(DV_LIST) --top fel_tb
SIM_UNIT = poppy sim --cache $(SIM_CACHE)

# Synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets.
# The macro simulation models are trusted library cells here.
ELAB = gatesyn lint --top $(TOP) --rules chip --no-latches $(addprefix --ours ,$(shell cat $(MACRO_LIST) 2>/dev/null)) -f $(RTL_LIST)
