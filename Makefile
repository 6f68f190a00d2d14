BUILD ?= build
SEED ?= 1
JOBS ?= $(shell nproc)
ONLY ?= .

include tools/flow.mk

RTL_LIST := rtl/gr_core.f
LINT_BUILDS := gr_core gr_core_layout
VERILATOR_LINT := verilator --lint-only -Wall -Wno-MULTITOP --bbox-unsup -fno-dfg
SLANG := slang --quiet

export SIM_RUN SIM_TOP SIM_SEED SIM_RANDOM_START

.PHONY: all ci lint lint-verilator lint-sched-full lint-slang test test-long targets elab model mutants clean

all: lint test elab

# Coverage runs outside CI: the top-level testbench does not build under Verilator within the
# time CI has, and the unit benches alone take about 40 minutes on two cores (known issues).
ci: lint test elab formal mutants

# LINT
# Verilator runs the whole layout build, the whole core at radix 16, and the full
# build's slices, crossbar and register file at full parameters. The full-size
# scheduler needs about 5 GB and 15 minutes, so it runs outside CI (lint-sched-full).
# slang elaborates both shipped builds whole. The DFG optimizer is off because
# it only serves simulation and doubles the lint time of the radix-16 core.
VERILATOR_TOPS := gr_core_layout gr_lint_r16 gr_lint_full
LINT_FILES := -f $(RTL_LIST) rtl/lint_waivers.vlt dv/lint/lint_waivers.vlt \
  dv/lint/gr_lint_r16.sv dv/lint/gr_lint_full.sv

lint: lint-verilator lint-slang

lint-verilator:
	@for top in $(VERILATOR_TOPS); do \
	  echo "verilator lint: $$top"; \
	  $(VERILATOR_LINT) $(LINT_FILES) --top-module $$top || exit 1; \
	done

lint-sched-full:
	$(VERILATOR_LINT) --unroll-count 1 -f dv/unit/sched/lint.f rtl/lint_waivers.vlt \
	  --top-module gr_sched_lint

lint-slang:
	@for top in $(LINT_BUILDS); do \
	  echo "slang: $$top"; \
	  $(SLANG) -f $(RTL_LIST) --top $$top || exit 1; \
	done

# TESTS
test:
	python3 dv/run_tests.py --list dv/tests.list --build $(BUILD)/test --jobs $(JOBS) \
	  --seed $(SEED) --only '$(ONLY)'

# LONG TESTS (outside CI)
# The Verilator builds of the unit and top-level testbenches and the slow
# full-size runs. Each Verilator build takes 1 to 30 minutes of compiler time.
test-long:
	python3 dv/run_tests.py --list dv/tests.list --build $(BUILD)/test --jobs $(JOBS) \
	  --seed $(SEED) --only '$(ONLY)' --long

# TARGET RUNS (outside CI)
# The specification's targets at radix 64, as parallel jobs of several hours of
# simulator time in all. Each log ends with its measured figure.
targets:
	python3 dv/run_tests.py --list dv/targets.list --build $(BUILD)/targets --jobs $(JOBS) \
	  --seed $(SEED) --only '$(ONLY)'

# SYNTHESIS LINT
elab:
	@mkdir -p $(BUILD)/elab
	@for top in $(LINT_BUILDS); do \
	  echo "synthesis lint: $$top"; \
	  $(ELAB_RUN) $(ELAB_TOP) $$top -f $(RTL_LIST) > $(BUILD)/elab/$$top.log 2>&1 \
	    || { tail -40 $(BUILD)/elab/$$top.log; exit 1; }; \
	  tail -3 $(BUILD)/elab/$$top.log; \
	done

# SYNTHESIS
# Every unit is synthesized once at full parameters and timed at the slow corner
# (syn/README.rst). ONLY picks units by name. The table is written even where a
# unit failed, and make fails after it.
.PHONY: synth
synth:
	@SYNTH_RUN='$(SYNTH_RUN)' python3 syn/run_synth.py --build $(BUILD)/synth \
	  --threads $(SYNTH_THREADS) --only '$(ONLY)'; status=$$?; \
	python3 syn/read_reports.py --build $(BUILD)/synth --only '$(ONLY)' \
	  --rst $(BUILD)/synth/tables.rst && exit $$status

# PROTOCOL MODELS (outside CI)
model:
	$(MAKE) -C dv/model BUILD=$(abspath $(BUILD))/model

# FORMAL
# Proofs at the FORMAL build and the SECDED codec at every ECC RAM width
# (doc/arch/formal.rst). Each proof runs with its own time limit, and a
# time-out or an undecided proof fails the target.
.PHONY: formal
formal:
	python3 dv/formal/run_formal.py --build $(BUILD)/formal --jobs $(JOBS) --only '$(ONLY)'

# The proofs outside CI as well (dv/formal/proofs.list)
.PHONY: formal-long
formal-long:
	python3 dv/formal/run_formal.py --build $(BUILD)/formal --jobs $(JOBS) --only '$(ONLY)' --long

# MUTANTS
mutants:
	python3 dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv --build $(BUILD)/mutants \
	  --jobs $(JOBS)

# COVERAGE
# Verilator line, branch and cover-point coverage of rtl/ over the unit testbenches and the
# top-level tests of dv/cover/runs.list, merged. Every exclusion and its reason is in
# dv/cover/exclusions.txt. The run fails below 90 % of lines or branches over rtl/, on a cover
# point that is not hit, and on any build or run that fails.
.PHONY: coverage
coverage:
	python3 dv/cover/run_coverage.py --runs dv/cover/runs.list \
	  --exclusions dv/cover/exclusions.txt --build $(BUILD)/coverage --jobs 2 --seed $(SEED)

clean:
	rm -rf $(BUILD)
