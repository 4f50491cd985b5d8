# =============================================================================
# tools.mk : team tool commands for elaboration, synthesis and layout
# =============================================================================

TOOLS_INCLUDED := 1

# Elaboration sets: name, file list, top
ELAB_SETS ?= full:rtl/gdc_full.f:gdc_top \
             tx_full:rtl/gdc_tx_full.f:gdc_tx_top

# Macro models are trusted and not judged
ELAB_MACROS := $(foreach model,$(wildcard dv/ram/*.sv),--ours $(model))
ELAB        := gatesyn lint --rules chip --no-latches -D GDC_MACROS $(ELAB_MACROS)

# Four-state simulator, which compiles and runs each test in one call. Its
# cache keeps the compiled testbench for the next test of the same bench,
# which took the scheduler tests from 0.4 to 0.6 s of CPU time down to 0.2
# to 0.3 s, and runs side by side share it.
SIM4       := poppy sim --cache $(abspath $(BUILD))/poppy-cache
TEST_EXTRA := test4 test4-top

# In CI the top-level reset runs need no vectors and start at once, while the
# unit runs wait for the two-state tests
CI_EARLY := test4-top
CI_LATE  := test4

.PHONY: test4 test4-top

# The unit runs share the cores with the mutants in CI
TEST4_JOBS ?= $(call share,1,2)

# The top-level benches of both blocks run millions of clocks and stay in the
# two-state runs
test4:
	$(PYTHON) dv/run_tests.py --simulator "$(SIM4)" --tag test4 --jobs $(TEST4_JOBS) \
	  --exclude $(TOP_BENCHES) \
	  --results $(RESULTS)/test4.txt

# Top-level resets from X, then from random states of the design, for the
# receiver and the transmitter: folder, bench, design, start states and, after
# a slash, the tests, reset_x where none are given. The DPI-C source reaches
# the command line through tb.f, and naming it again links it twice.
TOP4_BENCHES := top:tb_top:gdc_top:x,random:1,random:2,random:3/reset_x,reset_one \
                tx_top:tb_tx_top:gdc_tx_top:x,random:1,random:2,random:3/reset_x,reset_x_one
TOP4_LIMIT   := 150

test4-top:
	@mkdir -p $(RESULTS)
	@: > $(RESULTS)/test4-top.txt
	@for bench in $(TOP4_BENCHES); do \
	  IFS=: read -r unit tb design states <<< "$$bench"; \
	  tests=reset_x; \
	  case $$states in */*) tests=$${states#*/}; states=$${states%%/*};; esac; \
	  mkdir -p $(BUILD)/$$unit; \
	  for test in $${tests//,/ }; do \
	  for state in $${states//,/ }; do \
	    options=""; [ $$state != x ] && options="--two-state=$$state --two-state-module $$design"; \
	    log=$(BUILD)/$$unit/$$test.test4-$${state/:/}.log; \
	    $(TIMED) test4-top --name $$unit-$$test-$${state/:/} --cpu-limit $(TOP4_LIMIT) -- \
	      $(SIM4) -f dv/$$unit/tb.f --top $$tb --seed 8 +test=$$test $$options > $$log 2>&1; code=$$?; \
	    if [ $$code = 0 ] && grep -q "^TEST PASSED $$test " $$log; \
	    then echo "pass test4 $$unit/$$test $$state" >> $(RESULTS)/test4-top.txt; \
	    elif [ $$code = 124 ]; then \
	      echo "fail test4 $$unit/$$test $$state stopped by its time-out of $(TOP4_LIMIT) s of CPU time (see $$log)" \
	        >> $(RESULTS)/test4-top.txt; \
	    else echo "fail test4 $$unit/$$test $$state (see $$log)" >> $(RESULTS)/test4-top.txt; fi; \
	  done; \
	  done; \
	done
	@$(CHECK_RESULTS) $(RESULTS)/test4-top.txt
	@cat $(RESULTS)/test4-top.txt

.PHONY: elab synth pnr

elab:
	@mkdir -p $(RESULTS)
	@: > $(RESULTS)/elab.txt
	@for set in $(ELAB_SETS); do \
	  IFS=: read -r name list top <<< "$$set"; \
	  if $(TIMED) elab --name $$name -- $(ELAB) --top $$top -f $$list > $(BUILD)/elab-$$name.log 2>&1; \
	  then echo "pass elab $$name" >> $(RESULTS)/elab.txt; \
	  else echo "fail elab $$name (see $(BUILD)/elab-$$name.log)" >> $(RESULTS)/elab.txt; fi; \
	done
	@$(CHECK_RESULTS) $(RESULTS)/elab.txt
	@cat $(RESULTS)/elab.txt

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
SYNTH_THREADS ?= 3
SYNTH_REPORTS := results memories estimate slack endpoints units worst cells end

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
	@sed -n '/^=== results/,/^=== estimate/p;/^=== slack/,/^=== units/p;/^=== cells/,/^=== end/p' \
	  $(1)/synth.log | grep -v -E '^=== (estimate|units|end)' >> $(1)/summary.txt
	@sed -n '/^=== estimate/,/^=== slack/p;/^=== worst/,/^=== cells/p' $(1)/synth.log > $(1)/paths.txt
	@echo "=== worst endpoint of each instance below 200 ps" >> $(1)/summary.txt
	@sed -n '/^=== units/,/^=== worst/p' $(1)/synth.log | \
	  awk '/^Endpoint/ {sub(",", "", $$2); sub(",", "", $$4); split($$2, name, "."); if (!seen[name[1]]++) print name[1], $$4}' \
	  >> $(1)/summary.txt
	@echo "synth $(2): $$(sed -n 's/^Note: \[FLOW-040\] \(.*\), by an estimate.*/\1/p' $(1)/summary.txt)"
endef

.PHONY: synth synth-units $(addprefix synth-,$(SYN_UNITS)) pnr $(addprefix pnr-,$(SYN_UNITS))
.PHONY: synth-tx

synth:
	@mkdir -p $(SYNTH_DIR)
	@$(GATESYN) $(SYNTH_SCRIPT) gdc_top $(SYNTH_DIR) $(SYNTH_SDC) -f rtl/gdc_full.f \
	  $(SYNTH_DEFINES) -threads $(SYNTH_THREADS) > $(SYNTH_DIR)/synth.log 2>&1 || \
	  { echo "fail synth gdc_top (see $(SYNTH_DIR)/synth.log)"; exit 1; }
	$(call synth_check,$(SYNTH_DIR),gdc_top)

# Transmitter at full size
synth-tx:
	@mkdir -p $(SYNTH_DIR)/tx
	@$(GATESYN) $(SYNTH_SCRIPT) gdc_tx_top $(SYNTH_DIR)/tx syn/gdc_tx_top.sdc -f rtl/gdc_tx_full.f \
	  $(SYNTH_DEFINES) -threads $(SYNTH_THREADS) > $(SYNTH_DIR)/tx/synth.log 2>&1 || \
	  { echo "fail synth gdc_tx_top (see $(SYNTH_DIR)/tx/synth.log)"; exit 1; }
	$(call synth_check,$(SYNTH_DIR)/tx,gdc_tx_top)

# Sources of a unit by its block, rx or tx, as syn/units.mk gives them
unit_full     = $(SYN_FULL_$(call syn_block,$(1)))
unit_reduced  = $(SYN_REDUCED_$(call syn_block,$(1)))
unit_sdc      = $(SYN_SDC_$(call syn_block,$(1)))
unit_wrappers = $(addprefix -v ,$(wildcard $(SYN_WRAPPERS_$(call syn_block,$(1)))))

# One unit at full size behind its wrapper
synth-units: $(addprefix synth-,$(SYN_UNITS))

$(addprefix synth-,$(SYN_UNITS)): synth-%:
	@mkdir -p $(SYNTH_DIR)/$*
	@$(GATESYN) $(SYNTH_SCRIPT) $(SYN_TOP_$*) $(SYNTH_DIR)/$* $(call unit_sdc,$*) -f $(call unit_full,$*) \
	  $(call unit_wrappers,$*) $(SYNTH_DEFINES) -threads $(SYNTH_THREADS) \
	  $(addprefix -G ,$(SYN_PARAMS_$*)) > $(SYNTH_DIR)/$*/synth.log 2>&1 || \
	  { echo "fail synth $* (see $(SYNTH_DIR)/$*/synth.log)"; exit 1; }
	$(call synth_check,$(SYNTH_DIR)/$*,$*)

# =============================================================================
# Layout
# =============================================================================

# Each unit of the reduced build goes through OpenROAD-flow-scripts with
# laypnr in place of openroad and the gatesyn netlist in place of its own
# synthesis. A unit is then checked against its layout reports and proved
# equal to its RTL, and both results stand in build/results/pnr-UNIT.txt.
PNR_DIR    := $(abspath $(BUILD))/pnr
PNR_UNITS  ?= $(SYN_UNITS)
PNR_CONFIG := $(CURDIR)/syn/pnr/config.mk
NUM_CORES  ?= 2
PNR_RESULT  = $(PNR_DIR)/$(1)/results/asap7/gdc_$(1)/base

.PHONY: equiv gate $(addprefix equiv-,$(SYN_UNITS))

pnr:
	@mkdir -p $(RESULTS)
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	cat $(addprefix $(RESULTS)/pnr-,$(addsuffix .txt,$(PNR_UNITS))) > $(RESULTS)/pnr.txt; \
	exit $$status

# Layout, report check and equivalence run in turn, and the unit fails if
# any of them does
$(addprefix pnr-,$(SYN_UNITS)): pnr-%:
	@mkdir -p $(PNR_DIR)/$*/synth $(RESULTS)
	@echo "fail pnr $*: did not finish" > $(RESULTS)/pnr-$*.txt
	@$(GATESYN) $(SYNTH_SCRIPT) $(SYN_TOP_$*) $(PNR_DIR)/$*/synth $(call unit_sdc,$*) -f $(call unit_reduced,$*) \
	  $(call unit_wrappers,$*) $(SYNTH_DEFINES) -threads $(SYNTH_THREADS) \
	  -stages $(PNR_DIR)/$*/synth/stages \
	  $(addprefix -G ,$(SYN_PARAMS_$*)) > $(PNR_DIR)/$*/synth/synth.log 2>&1 || \
	  { echo "fail pnr $*: synthesis (see $(PNR_DIR)/$*/synth/synth.log)" | tee $(RESULTS)/pnr-$*.txt; exit 1; }
	$(call synth_check,$(PNR_DIR)/$*/synth,$*)
	@rm -rf $(PNR_DIR)/$*/results $(PNR_DIR)/$*/logs $(PNR_DIR)/$*/reports $(PNR_DIR)/$*/objects
	@$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) PNR_UNIT=$* \
	  WORK_HOME=$(PNR_DIR)/$* OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(NUM_CORES) \
	  SYNTH_NETLIST_FILES=$(PNR_DIR)/$*/synth/$(SYN_TOP_$*).v \
	  > $(PNR_DIR)/$*/flow.log 2>&1 || \
	  { echo "fail pnr $*: flow (see $(PNR_DIR)/$*/flow.log)" | tee $(RESULTS)/pnr-$*.txt; exit 1; }
	@status=0; \
	$(PYTHON) syn/pnr/check_layout.py $(PNR_DIR)/$* $* > $(RESULTS)/pnr-$*.txt || status=1; \
	$(MAKE) --no-print-directory equiv-$* || status=1; \
	cat $(RESULTS)/equiv-$*.txt >> $(RESULTS)/pnr-$*.txt; \
	cat $(RESULTS)/pnr-$*.txt; \
	exit $$status

# =============================================================================
# Equivalence
# =============================================================================

# The routed netlist of a unit against its RTL, with the macros as black boxes
# compared at their pins. eqcheck refuses inputs in its working folder, so
# they are copied one folder below it.
EQUIV_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
EQUIV_LIBS    := $(addprefix $(EQUIV_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                 asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                 asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz) \
                 $(sort $(wildcard $(EQUIV_LIB_DIR)/fakeram7_*.lib $(EQUIV_LIB_DIR)/fakeregfile_*.lib))
EQUIV_WALL    ?= 3600
EQUIV_UNITS   ?= $(PNR_UNITS)

empty :=
space := $(empty) $(empty)
comma := ,
EQUIV_LIB_LIST := $(subst $(space),$(comma)$(space),$(foreach lib,$(EQUIV_LIBS),'$(lib)'))

equiv:
	@mkdir -p $(RESULTS)
	@status=0; \
	for unit in $(EQUIV_UNITS); do $(MAKE) --no-print-directory equiv-$$unit || status=1; done; \
	cat $(addprefix $(RESULTS)/equiv-,$(addsuffix .txt,$(EQUIV_UNITS))) > $(RESULTS)/equiv.txt; \
	cat $(RESULTS)/equiv.txt; \
	exit $$status

$(addprefix equiv-,$(SYN_UNITS)): equiv-%:
	@mkdir -p $(RESULTS)
	@rm -rf $(PNR_DIR)/$*/equiv && mkdir -p $(PNR_DIR)/$*/equiv/in
	@test -f $(call PNR_RESULT,$*)/6_final.v && test -d $(PNR_DIR)/$*/synth/stages || \
	  { echo "fail equiv $*: no routed netlist or synthesis stages (run make pnr-$*)" \
	    | tee $(RESULTS)/equiv-$*.txt; exit 1; }
	@$(GATESYN) ref --top $(SYN_TOP_$*) $(addprefix --lib ,$(EQUIV_LIBS)) -D GDC_MACROS \
	  -f $(call unit_reduced,$*) $(call unit_wrappers,$*) \
	  $(addprefix -G ,$(SYN_PARAMS_$*)) -o $(PNR_DIR)/$*/equiv/in/ref.v \
	  --findings $(PNR_DIR)/$*/equiv/in/findings.txt > $(PNR_DIR)/$*/equiv/ref.log 2>&1 || \
	  { echo "fail equiv $*: reference (see $(PNR_DIR)/$*/equiv/ref.log)" | tee $(RESULTS)/equiv-$*.txt; exit 1; }
	@cp $(call PNR_RESULT,$*)/6_final.v $(PNR_DIR)/$*/equiv/in/net.v
	@cp -r $(PNR_DIR)/$*/synth/stages $(PNR_DIR)/$*/equiv/in/stages
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(SYN_TOP_$*)'"; \
	   echo "verilog_design2_top: '$(SYN_TOP_$*)'"; \
	   echo "liberty_files: [$(EQUIV_LIB_LIST)]"; \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk']"; \
	   echo "hints: ['in/stages']"; \
	   echo "budget_wall_s: $(EQUIV_WALL)"; } > $(PNR_DIR)/$*/equiv/job.yaml
	@cd $(PNR_DIR)/$*/equiv && eqcheck --config job.yaml > eqcheck.log 2>&1; code=$$?; \
	verdict=$$(sed -n 's/.*Verdict: //p' eqcheck.log | tail -1 | cut -c1-160); \
	if [ $$code -eq 0 ]; then echo "pass equiv $*: $$verdict" | tee $(abspath $(RESULTS))/equiv-$*.txt; \
	else echo "fail equiv $*: exit $$code, $${verdict:-no verdict} (see $(PNR_DIR)/$*/equiv/eqcheck.log)" \
	  | tee $(abspath $(RESULTS))/equiv-$*.txt; exit 1; fi

# =============================================================================
# Gate-level test
# =============================================================================

# The reduced tops are synthesized and run in Poppy with the kit's cell models
# and the testbench's macro models. Timing checks are off, and registers start
# at X.
GATE_DIR      := $(abspath $(BUILD))/gate
GATE_CELLS    := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))
GATE_TESTS    ?= reset_x registers
GATE_TX_TESTS ?= registers
GATE_LIMIT    ?= 1800

.PHONY: gate-rx gate-tx

gate:
	@mkdir -p $(RESULTS)
	@status=0; \
	$(MAKE) --no-print-directory gate-rx || status=1; \
	$(MAKE) --no-print-directory gate-tx || status=1; \
	cat $(RESULTS)/gate-rx.txt $(RESULTS)/gate-tx.txt > $(RESULTS)/gate.txt; \
	exit $$status

# Receiver: reset_x needs no vectors, the other tests take them from the model
gate-rx:
	@mkdir -p $(GATE_DIR)/synth $(RESULTS)
	@: > $(RESULTS)/gate-rx.txt
	@$(GATESYN) $(SYNTH_SCRIPT) gdc_top $(GATE_DIR)/synth $(SYNTH_SDC) -f rtl/gdc_reduced.f \
	  $(SYNTH_DEFINES) -threads $(SYNTH_THREADS) > $(GATE_DIR)/synth/synth.log 2>&1 || \
	  { echo "fail gate: synthesis (see $(GATE_DIR)/synth/synth.log)" | tee $(RESULTS)/gate-rx.txt; exit 1; }
	$(call synth_check,$(GATE_DIR)/synth,gdc_top reduced)
	@for test in $(GATE_TESTS); do \
	  log=$(GATE_DIR)/$$test.log; \
	  if [ $$test != reset_x ] && ! $(PYTHON) dv/top/vectors.py --build reduced --out $(GATE_DIR)/vectors \
	       --test $$test > $(GATE_DIR)/vectors-$$test.log 2>&1; then \
	    echo "fail gate top/$$test: vectors (see $(GATE_DIR)/vectors-$$test.log)" >> $(RESULTS)/gate-rx.txt; \
	  elif timeout $(GATE_LIMIT) $(SIM4) -f dv/top/tb_gate.f $(GATE_DIR)/synth/gdc_top.v $(GATE_CELLS) \
	       -nospecify --top tb_top --seed 8 +test=$$test +vectors=$(GATE_DIR)/vectors > $$log 2>&1 \
	       && grep -q "^TEST PASSED $$test" $$log; then \
	    echo "pass gate top/$$test" >> $(RESULTS)/gate-rx.txt; \
	  else echo "fail gate top/$$test (see $$log)" >> $(RESULTS)/gate-rx.txt; fi; \
	done
	@$(CHECK_RESULTS) $(RESULTS)/gate-rx.txt
	@cat $(RESULTS)/gate-rx.txt

# Transmitter: registers needs no vectors. Its bench asserts that no control
# output is unknown in any clock after reset, so a pass also covers the reset
# from X.
GATE_TX_DIR := $(GATE_DIR)/tx

gate-tx:
	@mkdir -p $(GATE_TX_DIR)/synth $(RESULTS)
	@: > $(RESULTS)/gate-tx.txt
	@$(GATESYN) $(SYNTH_SCRIPT) gdc_tx_top $(GATE_TX_DIR)/synth syn/gdc_tx_top.sdc -f rtl/gdc_tx_reduced.f \
	  $(SYNTH_DEFINES) -threads $(SYNTH_THREADS) > $(GATE_TX_DIR)/synth/synth.log 2>&1 || \
	  { echo "fail gate: synthesis (see $(GATE_TX_DIR)/synth/synth.log)" | tee $(RESULTS)/gate-tx.txt; exit 1; }
	$(call synth_check,$(GATE_TX_DIR)/synth,gdc_tx_top reduced)
	@for test in $(GATE_TX_TESTS); do \
	  log=$(GATE_TX_DIR)/$$test.log; \
	  if [ $$test != registers ] && ! $(PYTHON) dv/tx_top/vectors.py --build reduced --out $(GATE_TX_DIR)/vectors \
	       --test $$test > $(GATE_TX_DIR)/vectors-$$test.log 2>&1; then \
	    echo "fail gate tx_top/$$test: vectors (see $(GATE_TX_DIR)/vectors-$$test.log)" >> $(RESULTS)/gate-tx.txt; \
	  elif timeout $(GATE_LIMIT) $(SIM4) -f dv/tx_top/tb_gate.f $(GATE_TX_DIR)/synth/gdc_tx_top.v $(GATE_CELLS) \
	       -nospecify --top tb_tx_top --seed 8 +test=$$test +vectors=$(GATE_TX_DIR)/vectors > $$log 2>&1 \
	       && grep -q "^TEST PASSED $$test" $$log; then \
	    echo "pass gate tx_top/$$test" >> $(RESULTS)/gate-tx.txt; \
	  else echo "fail gate tx_top/$$test (see $$log)" >> $(RESULTS)/gate-tx.txt; fi; \
	done
	@$(CHECK_RESULTS) $(RESULTS)/gate-tx.txt
	@cat $(RESULTS)/gate-tx.txt
