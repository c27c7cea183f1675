# Felling-L2 build and check targets

BUILD ?= build
JOBS ?= $(shell nproc)

RTL_LIST := rtl/fel_l2.f
MACRO_LIST := rtl/macros_sim.f
DV_LIST := dv/dv.f
TOP := fel_l2

# Simulator, synthesis and equivalence commands
include tools/tools.mk
-include model/model.mk

.PHONY: all lint lint-verilator lint-slang test elab model synth mutants formal clean

all: lint elab test

lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) lint/waivers.vlt -f $(MACRO_LIST) -f $(RTL_LIST)

# slang waivers: unused-def because every module of the lists is elaborated under one top, and the
# two unused-signal checks because Verilator's UNUSEDSIGNAL covers them with a reason per waiver
SLANG_WAIVERS := -Wno-unused-def -Wno-unused-but-set-variable -Wno-unused-package-parameter

lint-slang:
	slang --top $(TOP) -Weverything -Werror $(SLANG_WAIVERS) -f $(MACRO_LIST) -f $(RTL_LIST)

test:
	python3 scripts/run_tests.py --out $(BUILD)/test --jobs $(JOBS) \
	  --unit-list dv/unit/units.txt --unit-command "$(SIM_UNIT)" \
	  --top-list dv/tests.txt --top-command "$(SIM_TOP)" \
	  --known dv/known_issues.txt
	python3 scripts/run_tests.py --out $(BUILD)/test_random_start --jobs $(JOBS) \
	  --top-list dv/tests_random_start.txt --top-command "$(SIM_TOP_RANDOM_START)" \
	  --known dv/known_issues.txt

elab:
	$(ELAB)

clean:
	rm -rf $(BUILD)

# Proofs at three L1s and two sets of two ways. sby exits non-zero on a failed, undecided or
# timed-out job, so any job failing fails the target.
FORMAL_JOB = rm -rf $(BUILD)/formal/$(1) && sby -d $(BUILD)/formal/$(1) -f dv/formal/fel_l2.sby $(1) \
  > $(BUILD)/formal/$(1).log 2>&1; status=$$?; grep -h "summary\|DONE" $(BUILD)/formal/$(1).log; exit $$status

# Every job runs at once, one core each
FORMAL_TASKS = bmc cover line_bmc line_cover story_bmc story_cover
.PHONY: $(addprefix formal-,$(FORMAL_TASKS))

formal:
	$(MAKE) -j$(words $(FORMAL_TASKS)) $(addprefix formal-,$(FORMAL_TASKS))

$(addprefix formal-,$(FORMAL_TASKS)): formal-%:
	mkdir -p $(BUILD)/formal
	$(call FORMAL_JOB,$*)

# Full-size synthesis at the slow corner, outside CI
synth:
	mkdir -p $(BUILD)/synth
	$(SYNTH) 2>&1 | tee $(BUILD)/synth/synth.log

# Deliberate one-line faults, each run on a copy of the RTL against its test
mutants:
	python3 scripts/mutants.py run --table dv/mutants/table.tsv --tests dv/mutants/tests.txt \
	  --waived dv/mutants/waived.txt --command "$(SIM_UNIT)" --out $(BUILD)/mutants --jobs $(JOBS) --timeout 300
