# =============================================================================
# tools.mk : team tool commands for elaboration, synthesis and layout
# =============================================================================

TOOLS_INCLUDED := 1

# Elaboration sets: name, file list, top
ELAB_SETS ?= full:rtl/gdc_full.f:gdc_top

# Macro models are trusted and not judged
ELAB_MACROS := $(foreach model,$(wildcard dv/ram/*.sv),--ours $(model))
ELAB        := gatesyn lint --rules chip --no-latches -D GDC_MACROS $(ELAB_MACROS)

# Four-state simulator, which compiles and runs each test in one call
SIM4       := poppy sim
TEST_EXTRA := test4 test4-top

.PHONY: test4 test4-top

test4:
	$(PYTHON) dv/run_tests.py --simulator "$(SIM4)" --tag test4 --exclude top top_load loops \
	  --results $(RESULTS)/test4.txt

# Top-level reset from X, then from random states of the design. The DPI-C
# source reaches the command line through tb.f, and naming it again links it twice.
TOP4_RESET  := $(SIM4) -f dv/top/tb.f --top tb_top --seed 8 +test=reset_x
TOP4_STATES := x random:1 random:2 random:3
TOP4_LIMIT  := 150

test4-top:
	@mkdir -p $(RESULTS) $(BUILD)/top
	@: > $(RESULTS)/test4-top.txt
	@for state in $(TOP4_STATES); do \
	  options=""; [ $$state != x ] && options="--two-state=$$state --two-state-module gdc_top"; \
	  log=$(BUILD)/top/reset_x.test4-$${state/:/}.log; \
	  if timeout $(TOP4_LIMIT) $(TOP4_RESET) $$options > $$log 2>&1 && grep -q '^TEST PASSED reset_x' $$log; \
	  then echo "pass test4 top/reset_x $$state" >> $(RESULTS)/test4-top.txt; \
	  else echo "fail test4 top/reset_x $$state (see $$log)" >> $(RESULTS)/test4-top.txt; fi; \
	done
	@cat $(RESULTS)/test4-top.txt
	@! grep -q '^fail' $(RESULTS)/test4-top.txt

.PHONY: elab synth pnr

elab:
	@mkdir -p $(RESULTS)
	@: > $(RESULTS)/elab.txt
	@for set in $(ELAB_SETS); do \
	  IFS=: read -r name list top <<< "$$set"; \
	  if $(ELAB) --top $$top -f $$list > $(BUILD)/elab-$$name.log 2>&1; \
	  then echo "pass elab $$name" >> $(RESULTS)/elab.txt; \
	  else echo "fail elab $$name (see $(BUILD)/elab-$$name.log)" >> $(RESULTS)/elab.txt; fi; \
	done
	@cat $(RESULTS)/elab.txt
	@! grep -q '^fail' $(RESULTS)/elab.txt

# =============================================================================
# Synthesis
# =============================================================================

include syn/units.mk

GATESYN       := gatesyn
LAYPNR        := $(shell command -v laypnr)
SYNTH_SCRIPT  := tools/synth.tcl
SYNTH_SDC     := syn/gdc_top.sdc
SYNTH_DIR     := $(BUILD)/synth
SYNTH_DEFINES := -D GDC_MACROS
SYNTH_REPORTS := results memories estimate slack endpoints worst cells end

# The run fails on an error, an SDC line that did not apply, or a report
# section that is missing from the log
define synth_check
	@! grep -q -E '^ERROR|\[SDC-002\]' $(1)/synth.log || \
	  { echo "fail synth $(2) (see $(1)/synth.log)"; exit 1; }
	@for section in $(SYNTH_REPORTS); do \
	  grep -q "^=== $$section" $(1)/synth.log || \
	    { echo "fail synth $(2): no $$section report"; exit 1; }; \
	done
	@grep -h -E '^Note: \[FLOW-04[06]\]' $(1)/synth.log > $(1)/summary.txt
	@sed -n '/^=== results/,/^=== estimate/p;/^=== slack/,/^=== worst/p;/^=== cells/,/^=== end/p' \
	  $(1)/synth.log | grep -v -E '^=== (estimate|worst|end)' >> $(1)/summary.txt
	@sed -n '/^=== estimate/,/^=== slack/p;/^=== worst/,/^=== cells/p' $(1)/synth.log > $(1)/paths.txt
	@echo "synth $(2): $$(sed -n 's/^Note: \[FLOW-040\] \(.*\), by an estimate.*/\1/p' $(1)/summary.txt)"
endef

.PHONY: synth synth-units $(addprefix synth-,$(SYN_UNITS)) pnr $(addprefix pnr-,$(SYN_UNITS))

synth:
	@mkdir -p $(SYNTH_DIR)
	@$(GATESYN) $(SYNTH_SCRIPT) gdc_top $(SYNTH_DIR) $(SYNTH_SDC) -f rtl/gdc_full.f \
	  $(SYNTH_DEFINES) > $(SYNTH_DIR)/synth.log 2>&1 || \
	  { echo "fail synth gdc_top (see $(SYNTH_DIR)/synth.log)"; exit 1; }
	$(call synth_check,$(SYNTH_DIR),gdc_top)

# One unit at full size behind its wrapper
synth-units: $(addprefix synth-,$(SYN_UNITS))

$(addprefix synth-,$(SYN_UNITS)): synth-%:
	@mkdir -p $(SYNTH_DIR)/$*
	@$(GATESYN) $(SYNTH_SCRIPT) $(SYN_TOP_$*) $(SYNTH_DIR)/$* $(SYNTH_SDC) -f rtl/gdc_full.f \
	  $(addprefix -v ,$(wildcard syn/wrappers/gdc_syn_*.sv)) $(SYNTH_DEFINES) \
	  $(addprefix -G ,$(SYN_PARAMS_$*)) > $(SYNTH_DIR)/$*/synth.log 2>&1 || \
	  { echo "fail synth $* (see $(SYNTH_DIR)/$*/synth.log)"; exit 1; }
	$(call synth_check,$(SYNTH_DIR)/$*,$*)

# =============================================================================
# Layout
# =============================================================================

# Each unit of the reduced build goes through OpenROAD-flow-scripts with
# laypnr in place of openroad and the gatesyn netlist in place of its own
# synthesis
PNR_DIR    := $(abspath $(BUILD))/pnr
PNR_UNITS  ?= $(SYN_UNITS)
PNR_CONFIG := $(CURDIR)/syn/pnr/config.mk
NUM_CORES  ?= $(shell nproc)

pnr: $(addprefix pnr-,$(PNR_UNITS))

$(addprefix pnr-,$(SYN_UNITS)): pnr-%:
	@mkdir -p $(PNR_DIR)/$*/synth
	@$(GATESYN) $(SYNTH_SCRIPT) $(SYN_TOP_$*) $(PNR_DIR)/$*/synth $(SYNTH_SDC) -f rtl/gdc_reduced.f \
	  $(addprefix -v ,$(wildcard syn/wrappers/gdc_syn_*.sv)) $(SYNTH_DEFINES) \
	  $(addprefix -G ,$(SYN_PARAMS_$*)) > $(PNR_DIR)/$*/synth/synth.log 2>&1 || \
	  { echo "fail pnr $*: synthesis (see $(PNR_DIR)/$*/synth/synth.log)"; exit 1; }
	$(call synth_check,$(PNR_DIR)/$*/synth,$*)
	@$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) PNR_UNIT=$* \
	  WORK_HOME=$(PNR_DIR)/$* OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(NUM_CORES) \
	  SYNTH_NETLIST_FILES=$(PNR_DIR)/$*/synth/$(SYN_TOP_$*).v \
	  > $(PNR_DIR)/$*/flow.log 2>&1 || \
	  { echo "fail pnr $*: flow (see $(PNR_DIR)/$*/flow.log)"; exit 1; }
	@$(PYTHON) syn/pnr/check_layout.py $(PNR_DIR)/$*/logs/asap7/gdc_$*/base $*
