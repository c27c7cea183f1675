# Protocol and pipeline models, run by make model

model_saved_goal := $(.DEFAULT_GOAL)

BUILD ?= build
MODEL_SRC := model
MODEL_OUT := $(BUILD)/model
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS ?= -O2 -mcx16
MODEL_THREADS ?= 2
MODEL_TIMEOUT ?= 300
MODEL_RUMUR_FLAGS ?= --quiet --threads $(MODEL_THREADS) --pack-state off

# Constant overrides per configuration (name=value, substituted into the model's const block)
MSG_CONFIGS := 3_2_2 2_2_1_atomics 3_2_2_atomics 2_3_1_parity 3_3_3 4_2_2 3_2_2_dma 3_2_2_dma_two_homes
MSG_SET_3_2_2 := L1_N=3 ADDR_N=2 THRESHOLD=2 FAULT_N=1
MSG_SET_2_2_1_atomics := L1_N=2 ADDR_N=2 THRESHOLD=1 ATOMICS=true CAS_ON=true AMO_ON=true FAULT_N=1
MSG_SET_3_2_2_atomics := L1_N=3 ADDR_N=2 THRESHOLD=2 ATOMICS=true RESERVATIONS=false CAS_ON=true AMO_ON=true FAULT_N=0
MSG_SET_2_3_1_parity := L1_N=2 ADDR_N=3 THRESHOLD=1 FAULT_N=2 FAULT_UNDER_TXN=false
MSG_SET_3_3_3 := L1_N=3 ADDR_N=3 THRESHOLD=3 FAULT_N=0 COH_DEPTH=1
MSG_SET_4_2_2 := L1_N=4 ADDR_N=2 THRESHOLD=2 FAULT_N=0 COH_DEPTH=1
MSG_SET_3_2_2_dma := L1_N=3 ADDR_N=2 THRESHOLD=2 FAULT_N=0 COH_DEPTH=1 EPISODE_EVENTS=1 DMA_ON=true
MSG_SET_3_2_2_dma_two_homes := L1_N=3 ADDR_N=2 THRESHOLD=2 FAULT_N=0 COH_DEPTH=1 EPISODE_EVENTS=1 DMA_ON=true HOME_PER_LINE=true

# A state whose only moves lead back to itself is a deadlock in the pipeline model,
# where a request waiting at the door keeps the clock running
MSG_DEADLOCK := stuck
PIPE_DEADLOCK := stuttering

# The message model's declaration order steers the symmetry reduction, so rumur
# must keep its record fields in place
MSG_FLAGS := --reorder-fields off
PIPE_FLAGS :=

# classes leaves out write transactions, which take it past the time limit at two
# classes, and updates runs them beside write passes at one class
PIPE_CONFIGS := tiny tiny_drain classes updates
PIPE_SET_tiny := DRAIN_CHECK=false
PIPE_SET_tiny_drain := LIVE_MAX=2
PIPE_SET_classes := CLASS_N=2 MASK_WRITES_IDLE=true WPASS_CYCLES=2 DRAIN_CHECK=false LIVE_MAX=2 WRITE_UPDATES=false
PIPE_SET_updates := LIVE_MAX=2 WPASS_CYCLES=2

model_sed = $(foreach kv,$(1),-e 's/^\(  $(word 1,$(subst =, ,$(kv))):\) .*;/\1 $(word 2,$(subst =, ,$(kv)));/')

# Build, run and check one model configuration. A run past MODEL_TIMEOUT seconds is
# stopped and fails.
define model_rules
$(MODEL_OUT)/$(1)_$(2).m: $(MODEL_SRC)/$(1).m $(MODEL_SRC)/model.mk
	@mkdir -p $(MODEL_OUT)
	sed -e '' $(call model_sed,$(3)) $$< > $$@
	@for kv in $(3); do \
	  grep -q "^  $$$${kv%%=*}: $$$${kv#*=};" $$@ || { echo "$(1) $(2): constant $$$${kv%%=*} not set"; rm -f $$@; exit 1; }; \
	done

$(MODEL_OUT)/$(1)_$(2).c: $(MODEL_OUT)/$(1)_$(2).m
	$(RUMUR) $(MODEL_RUMUR_FLAGS) $(5) --deadlock-detection $(4) --output $$@ $$<

$(MODEL_OUT)/$(1)_$(2): $(MODEL_OUT)/$(1)_$(2).c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $$@ $$< -lpthread

.PHONY: model-$(1)-$(2)
model-$(1)-$(2): $(MODEL_OUT)/$(1)_$(2)
	@echo "running $(1) $(2)"
	@start=$$$$(date +%s); \
	timeout $(MODEL_TIMEOUT) $(MODEL_OUT)/$(1)_$(2) > $(MODEL_OUT)/$(1)_$(2).log 2>&1; \
	status=$$$$?; end=$$$$(date +%s); \
	states=$$$$(grep -A2 'State Space Explored' $(MODEL_OUT)/$(1)_$(2).log | tail -1 | sed 's/^[[:space:]]*//'); \
	if [ $$$$status -eq 124 ]; then \
	  echo "$(1) $(2): FAIL, time-out after $(MODEL_TIMEOUT) s, log in $(MODEL_OUT)/$(1)_$(2).log"; \
	  exit 1; \
	elif [ $$$$status -eq 0 ] && grep -q 'No error found' $(MODEL_OUT)/$(1)_$(2).log; then \
	  echo "$(1) $(2): PASS, $$$$states (wall $$$$((end - start)) s)"; \
	else \
	  grep -A3 'error trace for' $(MODEL_OUT)/$(1)_$(2).log; \
	  echo "$(1) $(2): FAIL (exit $$$$status), $$$$states, log in $(MODEL_OUT)/$(1)_$(2).log"; \
	  exit 1; \
	fi

model: model-$(1)-$(2)
endef

.PHONY: model
$(foreach cfg,$(MSG_CONFIGS),$(eval $(call model_rules,fel_msg,$(cfg),$(MSG_SET_$(cfg)),$(MSG_DEADLOCK),$(MSG_FLAGS))))
$(foreach cfg,$(PIPE_CONFIGS),$(eval $(call model_rules,fel_pipe,$(cfg),$(PIPE_SET_$(cfg)),$(PIPE_DEADLOCK),$(PIPE_FLAGS))))

.DEFAULT_GOAL := $(model_saved_goal)
