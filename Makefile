# =============================================================================
# Makefile : lint, test, elaboration and model runs
# =============================================================================

SHELL   := /bin/bash
PYTHON  ?= python3
BUILD   ?= $(or $(GDC_BUILD),build)
export GDC_BUILD := $(abspath $(BUILD))
RESULTS := $(BUILD)/results

export PYTHONPATH := $(CURDIR)/dv/model

# Compiler cache for the testbench builds, where it is installed. Every build
# compiles the same simulator run-time library, and the copies of one
# testbench that the mutants build differ in one module.
ifneq ($(shell command -v ccache),)
export OBJCACHE   := ccache
export CCACHE_DIR := $(GDC_BUILD)/ccache
endif

# Shipped builds: name, file list, top, defines
LINT_SETS ?= full:rtl/gdc_full.f:gdc_top: \
             reduced:rtl/gdc_reduced.f:gdc_top:GDC_REDUCED \
             formal:rtl/gdc_formal.f:gdc_top:GDC_FORMAL \
             tx_full:rtl/gdc_tx_full.f:gdc_tx_top: \
             tx_reduced:rtl/gdc_tx_reduced.f:gdc_tx_top:GDC_REDUCED \
             tx_formal:rtl/gdc_tx_formal.f:gdc_tx_top:GDC_FORMAL

VERILATOR_LINT := verilator --lint-only -Wall rtl/lint.vlt
SLANG          := slang --quiet

# Timed commands leave wall and CPU time in build/timing: STEP NAME -- COMMAND.
# Each has a CPU-time limit, so that no step can hang CI, and a command may
# give its own after this one.
PIECE_LIMIT   ?= 900
TIMED          = $(PYTHON) dv/timing.py --kind $(or $(TIMED_KIND),piece) --cpu-limit $(PIECE_LIMIT) --step

-include tools/tools.mk
include formal/formal.mk

.PHONY: all ci lint test coverage mutants elab model-test selftest model-measure model-study model-loops model-tx-study synth pnr clean

all: lint test elab

# Step results. A failure listed in the known issues is marked known in its
# result file, and any other failure fails the step.
CHECK_RESULTS := $(PYTHON) dv/results.py --check

# Job counts follow the cores that nproc reports, which taskset limits, so
# that a small machine is not oversubscribed. share(N,D) is N/D of them, at
# least one.
CORES          := $(shell nproc)
comma          := ,
space          := $(subst ,, )
share           = $(shell echo $$(( $(CORES) * $(1) / $(2) > 0 ? $(CORES) * $(1) / $(2) : 1 )))

# The proofs, the model and CI self-tests, lint, elaboration and the top-level
# four-state reset runs need no test build and start at once, the longest
# proofs first. The two-state tests collect coverage as they run, in two runs
# side by side. The top-level benches of CI_TOP_BENCHES, whose tests are the
# longest, take most cores. The unit benches take the rest, those with the
# longest tests first, and the mutants and the four-state unit tests follow
# them at once, since they need only the unit results and vectors. The
# coverage report is made when both runs have ended. The longest tests start
# as soon as their build ends, ahead of the other tests. The top-level benches
# are built in the order of CI_TOP_FIRST, tx_loopback first, since its one
# test is the longest piece of the run and took the last slot when it was
# built fourth. dv/timing.py --estimate replays this schedule and must follow
# it, the build order included. The proofs take at least two jobs, so that on
# 2 cores the longest ones do not queue behind each other at the end.
CI_TEST_JOBS   ?= $(CORES)
CI_UNIT_JOBS   ?= $(call share,1,2)
CI_FORMAL_JOBS ?= $(shell jobs=$(call share,1,2); echo $$(( jobs > 2 ? jobs : 2 )))
CI_PARALLEL    ?= 2
CI_TOP_FIRST   ?= tx_loopback top top_load tx_top tx_top_load loops
CI_TOP_BENCHES ?= $(CI_TOP_FIRST) $(filter-out $(CI_TOP_FIRST),$(TOP_BENCHES))
CI_EARLY       ?=
CI_LATE        ?= $(TEST_EXTRA)
CI_LONGEST     ?= tx_loopback/loopback_all tx_top_load/purity top/lock top_load/selectivity \
                  top_load/accuracy top/retune top/overload
CI_UNIT_FIRST  ?= tx_scheduler tx_regs fft scheduler_full scheduler symbol tx_place tx_pfb
CI_UNIT_LONGEST ?= tx_regs/saturation tx_scheduler/random_6 tx_scheduler/random_2 \
                  tx_scheduler/random_5 tx_scheduler/random_1 tx_scheduler/random_4
FORMAL_FIRST   ?= formal-scheduler-admitted formal-issue-scenario formal-scheduler-bmc \
                  formal-output-prove formal-issue-bmc formal-record_fifo-prove
CI_STEP        := $(PYTHON) dv/timing.py --kind step --step ci --name
CI_TESTS        = $(PYTHON) dv/run_tests.py --coverage --build-timeout $(BUILD_LIMIT) $(TEST_LIMIT) \
                  --cacheable $(subst $(space),$(comma),$(MUTANT_UNITS))

ci:
	@mkdir -p $(RESULTS); rm -rf $(BUILD)/timing; status=0; early=""; \
	$(CI_STEP) formal -- $(MAKE) --no-print-directory -k -j$(CI_FORMAL_JOBS) \
	  $(filter $(FORMAL_TARGETS),$(FORMAL_FIRST)) formal > $(BUILD)/ci-formal.log 2>&1 & early="$$!"; \
	for target in model-test selftest lint elab $(CI_EARLY); do \
	  $(CI_STEP) $$target -- $(MAKE) --no-print-directory $$target > $(BUILD)/ci-$$target.log 2>&1 & \
	  early="$$early $$!"; \
	done; \
	( part=0; \
	  $(CI_STEP) test-units -- $(CI_TESTS) --exclude $(CI_TOP_BENCHES) --jobs $(CI_UNIT_JOBS) \
	    --first $(CI_UNIT_FIRST) --longest $(CI_UNIT_LONGEST) \
	    --step test-units --results $(RESULTS)/test-units.txt || part=1; \
	  $(CI_STEP) late -- $(MAKE) --no-print-directory -k -j$(CI_PARALLEL) --output-sync=target \
	    TEST_COVERAGE=1 MUTANT_RESULTS=$(RESULTS)/test-units.txt mutants $(CI_LATE) || part=1; \
	  exit $$part ) > $(BUILD)/ci-units.log 2>&1 & units=$$!; \
	$(CI_STEP) test-top -- $(CI_TESTS) $(CI_TOP_BENCHES) --first $(CI_TOP_FIRST) --jobs $(CI_TEST_JOBS) \
	  --longest $(CI_LONGEST) --step test-top --results $(RESULTS)/test.txt || status=1; \
	wait $$units || status=1; \
	cat $(BUILD)/ci-units.log; \
	$(CI_STEP) coverage -- $(MAKE) --no-print-directory TEST_COVERAGE=1 coverage || status=1; \
	for job in $$early; do wait $$job || status=1; done; \
	for target in formal model-test selftest lint elab $(CI_EARLY); do cat $(BUILD)/ci-$$target.log; done; \
	$(PYTHON) dv/timing.py --report; \
	exit $$status

# =============================================================================
# Lint
# =============================================================================

lint:
	@mkdir -p $(RESULTS)
	@: > $(RESULTS)/lint.txt
	@for set in $(LINT_SETS); do \
	  IFS=: read -r name list top define <<< "$$set"; \
	  defs=""; [ -n "$$define" ] && defs="+define+$$define"; \
	  sdefs=""; [ -n "$$define" ] && sdefs="-D$$define"; \
	  if $(TIMED) lint --name verilator-$$name -- $(VERILATOR_LINT) $$defs -f $$list --top-module $$top \
	    > $(BUILD)/lint-verilator-$$name.log 2>&1; \
	  then echo "pass lint verilator $$name" >> $(RESULTS)/lint.txt; \
	  else echo "fail lint verilator $$name (see $(BUILD)/lint-verilator-$$name.log)" >> $(RESULTS)/lint.txt; fi; \
	  if $(TIMED) lint --name slang-$$name -- $(SLANG) $$sdefs -f $$list --top $$top \
	    > $(BUILD)/lint-slang-$$name.log 2>&1; \
	  then echo "pass lint slang $$name" >> $(RESULTS)/lint.txt; \
	  else echo "fail lint slang $$name (see $(BUILD)/lint-slang-$$name.log)" >> $(RESULTS)/lint.txt; fi; \
	done
	@$(CHECK_RESULTS) $(RESULTS)/lint.txt
	@cat $(RESULTS)/lint.txt

# =============================================================================
# Tests
# =============================================================================

# Two-state tests first, since the four-state runs reuse their vectors. With
# TEST_COVERAGE=1 they are built with coverage and leave their databases for
# the coverage step.
TEST_COVERAGE ?= 0
BUILD_LIMIT   := 5400
COVERAGE_RUN  := $(if $(filter 1,$(TEST_COVERAGE)),--coverage --build-timeout $(BUILD_LIMIT))
# The limit of a test is on CPU time, so it does not depend on the load of
# the machine. The longest top-level tests take about 10 minutes with
# coverage.
TEST_LIMIT    := --test-timeout 2400
TEST_JOBS     ?= $(shell nproc)
TEST_FIRST    ?= top top_load tx_top_load tx_loopback loops tx_top scheduler_full

# Top-level testbenches run millions of clocks and have no four-state unit
# run, so the four-state runs never wait for their vectors
TOP_BENCHES   := top_load top tx_top_load tx_loopback tx_top loops
TEST_UNITS    ?=

test: model-test selftest
	@status=0; \
	$(PYTHON) dv/run_tests.py $(TEST_UNITS) $(COVERAGE_RUN) $(TEST_LIMIT) --jobs $(TEST_JOBS) \
	  --first $(TEST_FIRST) --results $(RESULTS)/test.txt || status=1; \
	for extra in $(TEST_EXTRA); do $(MAKE) --no-print-directory $$extra || status=1; done; \
	exit $$status

# Coverage builds sit in build/<unit>/cov and leave the test builds alone. After
# a test run with TEST_COVERAGE=1 only the report is made.
coverage:
	@status=0; \
	if [ "$(TEST_COVERAGE)" != 1 ]; then \
	  $(PYTHON) dv/run_tests.py --coverage --tag coverage-test --build-timeout $(BUILD_LIMIT) $(TEST_LIMIT) \
	    --results $(RESULTS)/coverage-tests.txt || status=1; \
	fi; \
	$(TIMED) coverage --name report -- $(PYTHON) dv/coverage_report.py --results $(RESULTS)/coverage.txt \
	  || status=1; \
	exit $$status

# Planted faults whose tests passed in this run
MUTANT_JOBS       ?= $(call share,1,2)
MUTANT_BUILD_JOBS ?= 2
MUTANT_RESULTS    ?= $(RESULTS)/test.txt
MUTANT_UNITS      := $(sort $(shell cut -f 5 dv/mutants/mutants.tsv | tail -n +2))

# After tests with coverage the mutants are built the same way, so that the
# compiler cache holds every file of their testbench that the fault leaves alone
mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) --build-jobs $(MUTANT_BUILD_JOBS) \
	  $(if $(filter 1,$(TEST_COVERAGE)),--coverage) --results $(MUTANT_RESULTS) --out $(RESULTS)/mutants.txt

model-test:
	@mkdir -p $(RESULTS)
	@if $(TIMED) model --name pytest -- $(PYTHON) -m pytest -q dv/model/tests > $(BUILD)/model-test.log 2>&1; \
	then echo "pass test model/pytest" > $(RESULTS)/model.txt; \
	else echo "fail test model/pytest (see $(BUILD)/model-test.log)" > $(RESULTS)/model.txt; fi
	@$(CHECK_RESULTS) $(RESULTS)/model.txt
	@cat $(RESULTS)/model.txt

# Tests of the CI's own summary, time-outs and schedule estimate
selftest:
	@mkdir -p $(RESULTS)
	@if $(TIMED) selftest --name pytest -- $(PYTHON) -m pytest -q -p no:cacheprovider dv/tests \
	  > $(BUILD)/selftest.log 2>&1; \
	then echo "pass test ci/selftest" > $(RESULTS)/selftest.txt; \
	else echo "fail test ci/selftest (see $(BUILD)/selftest.log)" > $(RESULTS)/selftest.txt; fi
	@$(CHECK_RESULTS) $(RESULTS)/selftest.txt
	@cat $(RESULTS)/selftest.txt

model-measure:
	$(PYTHON) dv/model/measure.py

model-study:
	$(PYTHON) dv/model/wordlength_study.py

model-loops:
	$(PYTHON) dv/model/loops.py

model-tx-study:
	$(PYTHON) dv/model/tx_wordlength_study.py

# =============================================================================
# Synthesis and layout
# =============================================================================

# elab, synth and pnr come from the tool include
ifndef TOOLS_INCLUDED
elab synth pnr:
	@echo "fail $@: tools/tools.mk is missing" ; exit 1
endif

clean:
	rm -rf $(BUILD)
