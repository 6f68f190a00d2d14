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

# The lint and synthesis lint tops share one pool of JOBS jobs, because the
# radix-16 core alone takes about 5 minutes and would otherwise leave the
# other jobs' cores idle. The mutants take their unmutated baseline from the
# test step's verdicts.
ci: checks test coverage formal
	@$(MAKE) --no-print-directory mutants MUTANT_BASELINE=$(BUILD)/test/verdicts.txt

.PHONY: checks
checks:
	@$(MAKE) --no-print-directory -j$(JOBS) --output-sync=target lint-verilator lint-slang elab

# LINT
# Verilator runs the whole layout build, the whole core at radix 16, and the full
# build's slices, crossbar and register file at full parameters. The full-size
# scheduler needs about 5 GB and 15 minutes, so it runs outside CI (lint-sched-full).
# slang elaborates both shipped builds whole. The DFG optimizer is off because
# it only serves simulation and doubles the lint time of the radix-16 core.
# Each top is a job of its own, JOBS at a time. The radix-16 core is the
# longest, at about 5 minutes and 5.7 GB.
VERILATOR_TOPS := gr_core_layout gr_lint_r16 gr_lint_full
LINT_FILES := -f $(RTL_LIST) rtl/lint_waivers.vlt dv/lint/lint_waivers.vlt \
  dv/lint/gr_lint_r16.sv dv/lint/gr_lint_full.sv

lint:
	@$(MAKE) --no-print-directory -j$(JOBS) --output-sync=target lint-verilator lint-slang

lint-verilator: $(addprefix lint-verilator-,$(VERILATOR_TOPS))

lint-verilator-%:
	@echo "verilator lint: $*"
	@$(VERILATOR_LINT) $(LINT_FILES) --top-module $*

lint-sched-full:
	$(VERILATOR_LINT) --unroll-count 1 -f dv/unit/sched/lint.f rtl/lint_waivers.vlt \
	  --top-module gr_sched_lint

lint-slang: $(addprefix lint-slang-,$(LINT_BUILDS))

lint-slang-%:
	@echo "slang: $*"
	@$(SLANG) -f $(RTL_LIST) --top $*

# TESTS
# Tests of one bench, top and defines share one simulator compile.
test:
	SIM_RUN='$(SIM_RUN) $(SIM_CACHE)' python3 dv/run_tests.py --list dv/tests.list \
	  --build $(BUILD)/test --jobs $(JOBS) --seed $(SEED) --only '$(ONLY)'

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
# The full build goes first, as the larger job (4.1 GB).
elab: $(addprefix elab-,$(LINT_BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "synthesis lint: $*"
	@$(ELAB_RUN) $(ELAB_TOP) $* -f $(RTL_LIST) > $(BUILD)/elab/$*.log 2>&1 \
	  || { tail -40 $(BUILD)/elab/$*.log; exit 1; }
	@tail -3 $(BUILD)/elab/$*.log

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

# LAYOUT (outside CI)
# The layout build is far past 40,000 cells, so each of its units is
# synthesized, placed and routed alone from syn/pnr/config.mk and
# syn/pnr/gr_layout.sdc, and each routed netlist is proved equal to its RTL.
# The whole build is then synthesized once for the netlist simulations.
# PNR_UNITS picks units; the netlist steps run only with all of them, and
# they run also where a unit fails.
PNR_BUILD = $(abspath $(BUILD))/pnr
PNR_UNITS ?= in_slice out_slice sched_row sched_out xbar csr stats ecc
PNR_ALL_UNITS := in_slice out_slice sched_row sched_out xbar csr stats ecc
PNR_READ := -f rtl/gr_core.f -D GR_ASAP7_MACROS syn/pnr/gr_layout_pkg.sv

.PHONY: pnr pnr-units pnr-netlist
pnr:
	@status=0; $(MAKE) --no-print-directory pnr-units || status=1; \
	if [ "$(strip $(PNR_UNITS))" = "$(PNR_ALL_UNITS)" ]; then \
	  $(MAKE) --no-print-directory pnr-netlist || status=1; \
	fi; \
	exit $$status

pnr-units:
	@rm -rf $(addprefix $(PNR_BUILD)/synth/,$(PNR_UNITS)) $(addprefix $(PNR_BUILD)/,$(PNR_UNITS))
	@mkdir -p $(PNR_BUILD)
	@SYNTH_RUN='$(PNR_SYNTH_RUN)' python3 syn/run_synth.py --units syn/pnr/units.list \
	  --types syn/pnr/gr_layout_pkg.sv --package gr_layout_pkg --cfg GR_CFG_LAYOUT \
	  --sdc syn/pnr/gr_layout.sdc --build $(PNR_BUILD)/synth --threads $(SYNTH_THREADS) \
	  --only '^($(subst $() ,|,$(strip $(PNR_UNITS))))$$'
	@for unit in $(PNR_UNITS); do \
	  top=gr_syn_$$unit; work=$(PNR_BUILD)/$$unit; mkdir -p $$work; \
	  echo "layout: $$unit"; start=$$(date +%s); flow=0; \
	  $(PNR_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk DESIGN_NAME=$$top \
	    SYNTH_NETLIST_FILES=$(PNR_BUILD)/synth/$$unit/netlist.v WORK_HOME=$$work \
	    > $$work/flow.log 2>&1 || flow=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  [ $$flow = 0 ] || tail -20 $$work/flow.log; \
	  start=$$(date +%s); equivalence=0; \
	  $(PNR_EQUIV) $$top $$work/equivalence $$work/results/asap7/$$top/base/6_final.v \
	    $(PNR_BUILD)/synth/$$unit/stages syn/libraries.f -- $(PNR_READ) \
	    $(PNR_BUILD)/synth/$$unit/$$top.sv || equivalence=$$?; \
	  printf 'flow_exit %s\nflow_seconds %s\nequivalence_exit %s\nequivalence_seconds %s\n' \
	    $$flow $$seconds $$equivalence $$(( $$(date +%s) - start )) > $$work/status.txt; \
	done
	@python3 syn/pnr/read_reports.py --build $(PNR_BUILD) --units '$(PNR_UNITS)' \
	  > $(PNR_BUILD)/layout.txt; status=$$?; cat $(PNR_BUILD)/layout.txt; exit $$status

# The netlist of the whole layout build, from unknown values, with the PDK's cell
# models and the project's macro models. It is synthesized whole for these runs.
PNR_NETLIST = $(PNR_BUILD)/netlist
PNR_LIBRARIES = $(shell grep -v '^\#' syn/libraries.f | envsubst)
PNR_NETLIST_MODELS = $(PNR_NETLIST)/netlist.v $(PNR_CELL_MODELS) $(wildcard $(CURDIR)/dv/models/*.sv)

pnr-netlist:
	@rm -rf $(PNR_NETLIST) $(PNR_BUILD)/netlist_test
	@mkdir -p $(PNR_NETLIST)
	@echo "synthesis: gr_core_layout"
	@start=$$(date +%s); \
	$(subst {out},$(PNR_NETLIST),$(SYNTH_RUN)) -top gr_core_layout -out $(PNR_NETLIST) \
	  -sdc syn/pnr/gr_layout.sdc -threads $(SYNTH_THREADS) $(addprefix -lib ,$(PNR_LIBRARIES)) \
	  -include rtl/pkg -define GR_ASAP7_MACROS -- $(filter-out +incdir%,$(shell cat $(RTL_LIST))) \
	  > $(PNR_NETLIST)/log.txt 2>&1 || { tail -20 $(PNR_NETLIST)/log.txt; exit 1; }; \
	echo "synthesis seconds $$(( $$(date +%s) - start ))"
	@grep -E '^(cells|flops|area|macros|worst_slack|estimate_slack) ' $(PNR_NETLIST)/summary.txt
	SIM_RUN='$(PNR_GATE_SIM) $(PNR_NETLIST_MODELS)' python3 dv/run_tests.py \
	  --list dv/gate/netlist.list --build $(PNR_BUILD)/netlist_test --jobs $(JOBS) --seed $(SEED)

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
	  --jobs $(JOBS) $(if $(MUTANT_BASELINE),--baseline $(MUTANT_BASELINE))

# COVERAGE
# Verilator line, branch and cover-point coverage of rtl/ over the unit testbenches and the
# top-level tests of dv/cover/runs.list, merged. Every exclusion and its reason is in
# dv/cover/exclusions.txt. The run fails below 90 % of lines or branches over rtl/, on a cover
# point that is not hit, on a missing or unparsed report, and on any build or run that fails.
# The report and the list of gaps are written to $(BUILD)/coverage.
.PHONY: coverage
coverage:
	python3 dv/cover/run_coverage.py --runs dv/cover/runs.list \
	  --exclusions dv/cover/exclusions.txt --build $(BUILD)/coverage --jobs 2 --seed $(SEED)

clean:
	rm -rf $(BUILD)
