# Felling-L2 build and check targets

BUILD ?= build
JOBS ?= $(shell nproc)

RTL_LIST := rtl/fel_l2.f
MACRO_LIST := rtl/macros_sim.f
DV_LIST := dv/dv.f
TOP := fel_l2

# Simulator, synthesis and equivalence commands
include tools/tools.mk
include tools/pnr.mk
-include model/model.mk

.PHONY: all lint lint-verilator lint-slang lint-units test test-open coverage elab model synth mutants mutant-relocate mutant-equivalence formal clean

all: lint elab test

lint: lint-verilator lint-slang lint-units

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) lint/waivers.vlt -f $(MACRO_LIST) -f $(RTL_LIST)

# slang waivers: unused-def because every module of the lists is elaborated under one top, and the
# two unused-signal checks because Verilator's UNUSEDSIGNAL covers them with a reason per waiver
SLANG_WAIVERS := -Wno-unused-def -Wno-unused-but-set-variable -Wno-unused-package-parameter

lint-slang:
	slang --top $(TOP) -Weverything -Werror $(SLANG_WAIVERS) -f $(MACRO_LIST) -f $(RTL_LIST)

# Units built ahead of their place in the top, each linted alone with the RTL files of its unit
# test's list. Alone, the package's typedefs and functions for the rest of the slice go unused.
UNIT_SLANG_WAIVERS := $(SLANG_WAIVERS) -Wno-unused-package-typedef -Wno-unused-package-subroutine
UNIT_LINT := fel_dma_rd:dv/unit/dma/dma_rd.f fel_dma_wr:dv/unit/dma/dma_wr.f

lint-units:
	@set -e; for unit in $(UNIT_LINT); do \
	  top=$${unit%%:*}; rtl=$$(grep '^rtl/' $${unit#*:}); \
	  echo "lint-units: $$top"; \
	  verilator --lint-only -Wall --top-module $$top lint/waivers.vlt $$rtl; \
	  slang --top $$top -Weverything -Werror $(UNIT_SLANG_WAIVERS) $$rtl; \
	done

test:
	python3 scripts/run_tests.py --out $(BUILD)/test --jobs $(JOBS) \
	  --unit-list dv/unit/units.txt --unit-command "$(SIM_UNIT)" \
	  --top-list dv/tests.txt --top-command "$(SIM_TOP)" \
	  --known dv/known_issues.txt
	python3 scripts/run_tests.py --out $(BUILD)/test_random_start --jobs $(JOBS) \
	  --top-list dv/tests_random_start.txt --top-command "$(SIM_TOP_RANDOM_START)" \
	  --known dv/known_issues.txt

# The same testbenches in Verilator, built once per file list under $(BUILD)/open. The C++ is
# compiled at -O1 to keep the build short, and ccache (where installed) serves the Verilator
# runtime that every build compiles again.
OPEN_CCACHE := $(shell command -v ccache)
OPEN_FLAGS := --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 \
  $(if $(OPEN_CCACHE),-MAKEFLAGS OBJCACHE=ccache)
OPEN_SIM = python3 scripts/verilator_sim.py --build $(BUILD)/open --jobs $(JOBS) --flags '$(OPEN_FLAGS)'
OPEN_TOP = $(OPEN_SIM) -f $(MACRO_LIST) -f $(RTL_LIST) -f $(DV_LIST) --top fel_tb

test-open:
	python3 scripts/run_tests.py --out $(BUILD)/test_open --jobs $(JOBS) --known dv/known_issues.txt --simulator verilator \
	  --unit-list dv/unit/units.txt --unit-command "$(OPEN_SIM)" \
	  --top-list dv/tests_open.txt --top-command "$(OPEN_TOP)"

# Line and branch coverage of the RTL over every unit and top-level test. COVERAGE_REPORT_ONLY=1
# prints the figures without failing below the target.
COVERAGE_TARGET := 90
COVERAGE_REPORT_ONLY ?= 0
COVERAGE_DATA = $(BUILD)/coverage/data

coverage:
	rm -rf $(COVERAGE_DATA)
	python3 scripts/run_tests.py --out $(BUILD)/coverage/logs --jobs $(JOBS) --known dv/known_issues.txt --simulator verilator \
	  --unit-list dv/unit/units.txt --unit-command "$(OPEN_SIM) --coverage $(COVERAGE_DATA)" \
	  --top-list dv/tests.txt --top-command "$(OPEN_TOP) --coverage $(COVERAGE_DATA)"
	verilator_coverage --write $(BUILD)/coverage/merged.dat $(COVERAGE_DATA)/*.dat
	verilator_coverage --write-info $(BUILD)/coverage/merged.info $(BUILD)/coverage/merged.dat
	python3 scripts/coverage_summary.py --data $(BUILD)/coverage/merged.dat --waivers dv/coverage_waivers.txt \
	  --logs $(BUILD)/coverage/logs --cover-points dv/cover_points.txt \
	  --target $(COVERAGE_TARGET) --report-only $(COVERAGE_REPORT_ONLY) --missed $(BUILD)/coverage/missed.txt

elab:
	$(ELAB)

clean:
	rm -rf $(BUILD)

# Proofs at three L1s and two sets of two ways. sby exits non-zero on a failed, undecided or
# timed-out job, so any job failing fails the target.
FORMAL_JOB = rm -rf $(BUILD)/formal/$(2) && sby -d $(BUILD)/formal/$(2) -f dv/formal/$(1).sby $(2) \
  > $(BUILD)/formal/$(2).log 2>&1; status=$$?; grep -h "summary\|DONE" $(BUILD)/formal/$(2).log; exit $$status

# Slice jobs and unit induction jobs, one core each
FORMAL_TASKS = flush_cover dma_bmc dma_cover story_cover line_bmc bmc cover line_cover atomic_cover story_bmc
UNIT_FORMAL_TASKS = coh_kind coh_cover rsp_kind rsp_cover wait_kind wait_cover pipe_kind \
  issue_kind csr_kind ingress_kind ingress_cover mshr_kind mshr_cover dma_rd_kind dma_rd_cover \
  dma_wr_kind dma_wr_cover
.PHONY: $(addprefix formal-,$(FORMAL_TASKS)) $(addprefix formal-unit-,$(UNIT_FORMAL_TASKS))

# At most one job per core, the longest first, so that none of them runs slow against its time-out
formal:
	$(MAKE) -j$(JOBS) $(addprefix formal-,$(FORMAL_TASKS)) \
	  $(addprefix formal-unit-,$(UNIT_FORMAL_TASKS))

$(addprefix formal-,$(FORMAL_TASKS)): formal-%:
	mkdir -p $(BUILD)/formal
	$(call FORMAL_JOB,fel_l2,$*)

$(addprefix formal-unit-,$(UNIT_FORMAL_TASKS)): formal-unit-%:
	mkdir -p $(BUILD)/formal
	$(call FORMAL_JOB,fel_units,$*)

# Full-size synthesis at the slow corner, outside CI
synth:
	mkdir -p $(BUILD)/synth
	$(SYNTH) 2>&1 | tee $(BUILD)/synth/synth.log

# Deliberate one-line faults, each run on a copy of the RTL against its test. MUTANTS=M13,M32
# runs only those rows.
MUTANTS ?=

mutants:
	python3 scripts/mutants.py run --table dv/mutants/table.tsv --tests dv/mutants/tests.txt \
	  --waived dv/mutants/waived.txt --equivalent dv/mutants/equivalent.txt --rtl-list $(RTL_LIST) \
	  --command "$(SIM_UNIT)" --out $(BUILD)/mutants --jobs $(JOBS) --timeout 300 --ids "$(MUTANTS)"

# Point the table's rows at the lines that hold their text after an RTL change, across files
mutant-relocate:
	python3 scripts/mutants.py relocate --table dv/mutants/table.tsv --units dv/mutants/units.txt \
	  --rtl-list $(RTL_LIST)

# The proofs of the survivors listed as equivalent, with Yosys's equivalence passes, outside CI
# (seconds each, since every proof is made on the module that holds its row)
mutant-equivalence:
	python3 scripts/mutants.py prove --table dv/mutants/table.tsv --equivalent dv/mutants/equivalent.txt \
	  --rtl-list $(RTL_LIST) --out $(BUILD)/mutant_equivalence --jobs $(JOBS) --ids "$(MUTANTS)"

# Release flow, outside CI: synthesis, layout at both corners, its figures, equivalence of the
# routed netlist and the gate-level test. Each stage's wall time goes to $(BUILD)/pnr/times.txt.
PNR_TIME = /usr/bin/time -a -o $(BUILD)/pnr/times.txt -f "$(1) %e s"

.PHONY: pnr pnr-synth pnr-layout pnr-figures pnr-equivalence pnr-gate-sim

# Synthesis must pass for the rest to run. The other steps all run, and any failure fails the target.
pnr:
	mkdir -p $(BUILD)/pnr
	rm -f $(BUILD)/pnr/times.txt
	$(MAKE) pnr-synth
	status=0; for step in pnr-layout pnr-figures pnr-equivalence pnr-gate-sim; do \
	  $(MAKE) $$step || { echo "FAIL $$step"; status=1; }; done; \
	  cat $(BUILD)/pnr/times.txt; exit $$status

pnr-synth:
	rm -rf $(BUILD)/pnr/synth $(BUILD)/pnr/equivalence
	mkdir -p $(BUILD)/pnr/synth $(BUILD)/pnr/equivalence/in
	$(call PNR_TIME,synthesis) $(PNR_SYNTH) > $(BUILD)/pnr/synth/synth.log 2>&1; \
	  status=$$?; cat $(BUILD)/pnr/synth/synth.log; exit $$status

pnr-layout:
	rm -rf $(BUILD)/pnr/flow
	$(call PNR_TIME,layout) $(PNR_FLOW)

pnr-figures:
	python3 scripts/pnr_figures.py --reports $(PNR_FLOW_REPORTS) --logs $(PNR_FLOW_LOGS) \
	  --sdc syn/fel_l2.sdc > $(BUILD)/pnr/figures.txt 2>&1; status=$$?; cat $(BUILD)/pnr/figures.txt; exit $$status

pnr-equivalence:
	rm -rf $(BUILD)/pnr/equivalence/in/ref.v* $(BUILD)/pnr/equivalence/in/routed.v
	$(PNR_REFERENCE)
	cp $(PNR_FLOW_RESULTS)/6_final.v $(BUILD)/pnr/equivalence/in/routed.v
	printf '%s\n' "$$PNR_EQ_JOB" > $(BUILD)/pnr/equivalence/job.yaml
	$(call PNR_TIME,equivalence) sh -c '$(PNR_EQUIVALENCE)' > $(BUILD)/pnr/equivalence/run.log 2>&1; \
	  status=$$?; tail -n 5 $(BUILD)/pnr/equivalence/run.log; exit $$status

pnr-gate-sim:
	mkdir -p $(BUILD)/pnr/gate_sim
	$(call PNR_TIME,gate-level test) $(PNR_GATE_SIM) > $(BUILD)/pnr/gate_sim/sim.log 2>&1; \
	  status=$$?; tail -n 20 $(BUILD)/pnr/gate_sim/sim.log; \
	  test $$status -eq 0 && grep -q "^TEST PASSED" $(BUILD)/pnr/gate_sim/sim.log
