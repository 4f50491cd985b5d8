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

# Timed commands leave wall and CPU time in build/timing: STEP NAME -- COMMAND
TIMED          = $(PYTHON) dv/timing.py --kind $(or $(TIMED_KIND),piece) --step

-include tools/tools.mk
include formal/formal.mk

.PHONY: all ci lint test coverage mutants elab model-test model-measure model-study model-loops model-tx-study synth pnr clean

all: lint test elab

# Step results. A failure listed in the known issues is marked known in its
# result file, and any other failure fails the step.
CHECK_RESULTS := $(PYTHON) dv/results.py --check

# The proofs, lint, elaboration and the early four-state runs need no test
# build, so they start at once beside the two-state tests, the longest proofs
# first. The two-state tests collect coverage as they run, with the
# longest testbenches built and run first. The coverage report, the mutants
# and the four-state unit tests then run side by side.
CI_PARALLEL    ?= 3
CI_FORMAL_JOBS ?= 2
CI_TEST_JOBS   ?= 6
CI_EARLY       ?=
CI_LATE        ?= $(TEST_EXTRA)
FORMAL_FIRST   ?= formal-scheduler-admitted formal-scheduler-scenario formal-issue-bmc
CI_STEP        := $(PYTHON) dv/timing.py --kind step --step ci --name

ci:
	@mkdir -p $(RESULTS); rm -rf $(BUILD)/timing; status=0; early=""; \
	$(CI_STEP) formal -- $(MAKE) --no-print-directory -k -j$(CI_FORMAL_JOBS) \
	  $(filter $(FORMAL_TARGETS),$(FORMAL_FIRST)) formal > $(BUILD)/ci-formal.log 2>&1 & early="$$!"; \
	for target in lint elab $(CI_EARLY); do \
	  $(CI_STEP) $$target -- $(MAKE) --no-print-directory $$target > $(BUILD)/ci-$$target.log 2>&1 & \
	  early="$$early $$!"; \
	done; \
	$(CI_STEP) test -- $(MAKE) --no-print-directory TEST_COVERAGE=1 TEST_EXTRA= TEST_JOBS=$(CI_TEST_JOBS) test \
	  || status=1; \
	$(CI_STEP) late -- $(MAKE) --no-print-directory -k -j$(CI_PARALLEL) --output-sync=target TEST_COVERAGE=1 \
	  coverage mutants $(CI_LATE) || status=1; \
	for job in $$early; do wait $$job || status=1; done; \
	for target in formal lint elab $(CI_EARLY); do cat $(BUILD)/ci-$$target.log; done; \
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
COVERAGE_RUN  := $(if $(filter 1,$(TEST_COVERAGE)),--coverage --build-timeout 2400)
# The longest top-level tests run about seven million clocks, which takes
# over ten minutes with coverage on a loaded machine
TEST_LIMIT    := --test-timeout 1800
TEST_JOBS     ?= $(shell nproc)
TEST_FIRST    ?= top top_load tx_top_load tx_loopback loops tx_top scheduler_full
TEST_UNITS    ?=

test: model-test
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
	  $(PYTHON) dv/run_tests.py --coverage --tag coverage-test --build-timeout 2400 $(TEST_LIMIT) \
	    --results $(RESULTS)/coverage-tests.txt || status=1; \
	fi; \
	$(PYTHON) dv/coverage_report.py --results $(RESULTS)/coverage.txt || status=1; \
	exit $$status

# Planted faults whose tests passed in this run
MUTANT_JOBS       ?= 4
MUTANT_BUILD_JOBS ?= 2

mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) --build-jobs $(MUTANT_BUILD_JOBS) \
	  --results $(RESULTS)/test.txt --out $(RESULTS)/mutants.txt

model-test:
	@mkdir -p $(RESULTS)
	@if $(TIMED) model --name pytest -- $(PYTHON) -m pytest -q dv/model/tests > $(BUILD)/model-test.log 2>&1; \
	then echo "pass test model/pytest" > $(RESULTS)/model.txt; \
	else echo "fail test model/pytest (see $(BUILD)/model-test.log)" > $(RESULTS)/model.txt; fi
	@$(CHECK_RESULTS) $(RESULTS)/model.txt
	@cat $(RESULTS)/model.txt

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
