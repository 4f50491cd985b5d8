# =============================================================================
# Makefile : lint, test, elaboration and model runs
# =============================================================================

SHELL   := /bin/bash
PYTHON  ?= python3
BUILD   ?= $(or $(GDC_BUILD),build)
export GDC_BUILD := $(abspath $(BUILD))
RESULTS := $(BUILD)/results

export PYTHONPATH := $(CURDIR)/dv/model

# Shipped builds: name, file list, top, defines
LINT_SETS ?= full:rtl/gdc_full.f:gdc_top: \
             reduced:rtl/gdc_reduced.f:gdc_top:GDC_REDUCED \
             formal:rtl/gdc_formal.f:gdc_top:GDC_FORMAL

VERILATOR_LINT := verilator --lint-only -Wall rtl/lint.vlt
SLANG          := slang --quiet

-include tools/tools.mk
include formal/formal.mk

.PHONY: all ci lint test coverage mutants elab model-test model-measure model-study model-loops synth pnr clean

all: lint test elab

# Every unit runs at the top level, so CI adds coverage, proofs and mutants.
# The two-state tests collect coverage as they run, so the coverage step only
# merges their databases, and the steps that need no new build run side by side.
CI_PARALLEL ?= 4

ci:
	@status=0; \
	$(MAKE) --no-print-directory lint || status=1; \
	$(MAKE) --no-print-directory TEST_COVERAGE=1 TEST_EXTRA= test || status=1; \
	$(MAKE) --no-print-directory -k -j$(CI_PARALLEL) --output-sync=target TEST_COVERAGE=1 \
	  $(TEST_EXTRA) elab coverage mutants formal || status=1; \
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
	  if $(VERILATOR_LINT) $$defs -f $$list --top-module $$top > $(BUILD)/lint-verilator-$$name.log 2>&1; \
	  then echo "pass lint verilator $$name" >> $(RESULTS)/lint.txt; \
	  else echo "fail lint verilator $$name (see $(BUILD)/lint-verilator-$$name.log)" >> $(RESULTS)/lint.txt; fi; \
	  if $(SLANG) $$sdefs -f $$list --top $$top > $(BUILD)/lint-slang-$$name.log 2>&1; \
	  then echo "pass lint slang $$name" >> $(RESULTS)/lint.txt; \
	  else echo "fail lint slang $$name (see $(BUILD)/lint-slang-$$name.log)" >> $(RESULTS)/lint.txt; fi; \
	done
	@cat $(RESULTS)/lint.txt
	@! grep -q '^fail' $(RESULTS)/lint.txt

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

test: model-test
	@status=0; \
	$(PYTHON) dv/run_tests.py $(COVERAGE_RUN) $(TEST_LIMIT) --results $(RESULTS)/test.txt || status=1; \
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

# Planted faults of the units whose own tests passed in this run
mutants:
	$(PYTHON) dv/mutants/run.py --results $(RESULTS)/test.txt --out $(RESULTS)/mutants.txt

model-test:
	@mkdir -p $(RESULTS)
	@if $(PYTHON) -m pytest -q dv/model/tests > $(BUILD)/model-test.log 2>&1; \
	then echo "pass test model/pytest" > $(RESULTS)/model.txt; \
	else echo "fail test model/pytest (see $(BUILD)/model-test.log)" > $(RESULTS)/model.txt; fi
	@cat $(RESULTS)/model.txt
	@! grep -q '^fail' $(RESULTS)/model.txt

model-measure:
	$(PYTHON) dv/model/measure.py

model-study:
	$(PYTHON) dv/model/wordlength_study.py

model-loops:
	$(PYTHON) dv/model/loops.py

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
