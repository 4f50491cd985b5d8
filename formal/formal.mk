# =============================================================================
# formal.mk : SymbiYosys proofs at the formal size
# =============================================================================

RESULTS        ?= $(BUILD)/results
FORMAL_BUILD   := $(BUILD)/formal

# Time-outs are CPU seconds of each solver process, so they hold on a loaded
# or small machine
FORMAL_TIMEOUT ?= 1500

# Proof set and task of every run
FORMAL_RUNS ?= record_fifo:prove \
               record_fifo:cover \
               output:prove \
               issue:bmc \
               issue:scenario \
               issue:progress \
               issue:flight \
               scheduler:bmc \
               scheduler:flight \
               scheduler:admitted \
               scheduler:restart \
               tx_scheduler:flight \
               tx_scheduler:checker \
               tx_scheduler:scenario \
               tx_input:prove \
               tx_place:prove \
               tx_subband:prove \
               tx_subband:tail \
               tx_pfb:prove \
               tx_pfb:prove_numbers

# Deeper bounded runs, too slow for every merge and kept out of make formal
FORMAL_DEEP_RUNS    ?= scheduler:admitted_deep \
                       scheduler:scenario \
                       scheduler:progress \
                       tx_input:prove_four \
                       tx_pfb:wrap
FORMAL_DEEP_TIMEOUT ?= 3600

# Bounded run of the transmit scheduler over every trace of its register
# script, whose depth takes longer than the CI can give
FORMAL_LONG_RUNS    ?= tx_scheduler:timed
FORMAL_LONG_TIMEOUT ?= 7200

# Unbounded proofs whose induction does not close yet, each a target of its
# own that fails until its invariants are written
FORMAL_OPEN_RUNS    ?=

FORMAL_TARGETS      := $(foreach run,$(FORMAL_RUNS),formal-$(subst :,-,$(run)))
FORMAL_DEEP_TARGETS := $(foreach run,$(FORMAL_DEEP_RUNS),formal-$(subst :,-,$(run)))
FORMAL_OPEN_TARGETS := $(foreach run,$(FORMAL_OPEN_RUNS),formal-$(subst :,-,$(run)))
FORMAL_LONG_TARGETS := $(foreach run,$(FORMAL_LONG_RUNS),formal-$(subst :,-,$(run)))
FORMAL_RUN           = $(PYTHON) dv/timing.py --step formal --kind proof --cpu-limit $(FORMAL_TIMEOUT) --name

.PHONY: formal formal-deep $(FORMAL_TARGETS) $(FORMAL_DEEP_TARGETS) $(FORMAL_OPEN_TARGETS) \
        $(FORMAL_LONG_TARGETS)

$(FORMAL_DEEP_TARGETS): FORMAL_TIMEOUT = $(FORMAL_DEEP_TIMEOUT)
$(FORMAL_LONG_TARGETS): FORMAL_TIMEOUT = $(FORMAL_LONG_TIMEOUT)

# A run passes when the tool reports its expected result, so a timeout fails
# it. A run whose set has a <task>_cover task passes only when that task
# finds one trace that meets every one of its covers, at the same depth for
# a bounded run and at the cover task's own depth for an unbounded proof.
# The clocked assertion of a cover task fails one step after the clock that
# meets its last cover, so that clock is reported.
$(FORMAL_TARGETS) $(FORMAL_DEEP_TARGETS) $(FORMAL_OPEN_TARGETS) $(FORMAL_LONG_TARGETS): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@set=$(word 1,$(subst -, ,$*)); task=$(word 2,$(subst -, ,$*)); \
	 verdict=pass; note=""; \
	 $(FORMAL_RUN) $* -- sby -f -d $(FORMAL_BUILD)/$* formal/$$set.sby $$task \
	   > $(FORMAL_BUILD)/$*.log 2>&1; code=$$?; \
	 [ $$code = 0 ] || verdict=fail; \
	 [ $$code = 124 ] && note=" stopped by its time-out of $(FORMAL_TIMEOUT) s of CPU time"; \
	 if sby --dumptasks formal/$$set.sby | grep -qx "$${task}_cover"; then \
	   depth=$$(sby --dumpcfg formal/$$set.sby $$task | awk '$$1 == "depth" {print $$2}'); \
	   mode=$$(sby --dumpcfg formal/$$set.sby $$task | awk '$$1 == "mode" {print $$2}'); \
	   cover_depth=$$(sby --dumpcfg formal/$$set.sby $${task}_cover | awk '$$1 == "depth" {print $$2}'); \
	   [ "$$mode" = prove ] && depth=$$cover_depth; \
	   covers=reached; \
	   $(FORMAL_RUN) $*_cover -- sby -f -d $(FORMAL_BUILD)/$*_cover formal/$$set.sby $${task}_cover \
	     > $(FORMAL_BUILD)/$*_cover.log 2>&1; code=$$?; \
	   [ $$code = 0 ] || covers=unreached; \
	   [ $$code = 124 ] && note="$$note, cover task stopped by its time-out of $(FORMAL_TIMEOUT) s of CPU time"; \
	   if [ -z "$$depth" ] || [ "$$depth" != "$$cover_depth" ]; then covers=unreached; fi; \
	   step=$$(sed -n 's/.*failed assertion .*a_reach_covers.* step \([0-9]*\).*/\1/p' \
	     $(FORMAL_BUILD)/$*_cover.log | head -n 1); \
	   [ -n "$$step" ] || covers=unreached; \
	   clock=$${step:+$$((step - 1))}; \
	   [ $$covers = reached ] || verdict=fail; \
	   if [ "$$mode" = prove ]; then \
	     note=" unbounded, covers $$covers by clock $${clock:-none} of $$depth$$note"; \
	   else \
	     note=" depth $$depth, covers $$covers by clock $${clock:-none}$$note"; \
	   fi; \
	 fi; \
	 echo "$$verdict formal $*$$note (see $(FORMAL_BUILD)/$*.log)" > $(FORMAL_BUILD)/$*.result

formal: $(FORMAL_TARGETS)
	@mkdir -p $(RESULTS)
	@cat $(foreach target,$(FORMAL_TARGETS),$(FORMAL_BUILD)/$(patsubst formal-%,%,$(target)).result) \
	  > $(RESULTS)/formal.txt
	@cat $(RESULTS)/formal.txt
	@$(CHECK_RESULTS) $(RESULTS)/formal.txt

formal-deep: $(FORMAL_DEEP_TARGETS)
	@mkdir -p $(RESULTS)
	@cat $(foreach target,$(FORMAL_DEEP_TARGETS),$(FORMAL_BUILD)/$(patsubst formal-%,%,$(target)).result) \
	  > $(RESULTS)/formal-deep.txt
	@cat $(RESULTS)/formal-deep.txt
	@$(CHECK_RESULTS) $(RESULTS)/formal-deep.txt

# =============================================================================
# Receive scheduler before and after the shared parts
# =============================================================================

# Gold copy of the scheduler from the release, before the split
SPLIT_REFERENCE ?= fc45cf3
SPLIT_BUILD     := $(FORMAL_BUILD)/scheduler_split

.PHONY: formal-scheduler-split

formal-scheduler-split:
	@mkdir -p $(SPLIT_BUILD) $(RESULTS)
	@git show $(SPLIT_REFERENCE):rtl/scheduler/gdc_scheduler.sv > $(SPLIT_BUILD)/gdc_scheduler.sv
	@sed 's|@REFERENCE@|$(SPLIT_BUILD)/gdc_scheduler.sv|' formal/scheduler_split.eqy > $(SPLIT_BUILD)/split.eqy
	@verdict=pass; note=""; \
	 $(FORMAL_RUN) scheduler-split -- eqy -f -j 1 -d $(SPLIT_BUILD)/run $(SPLIT_BUILD)/split.eqy \
	   > $(SPLIT_BUILD).log 2>&1; code=$$?; \
	 [ $$code = 0 ] || verdict=fail; \
	 [ $$code = 124 ] && note=" stopped by its time-out of $(FORMAL_TIMEOUT) s of CPU time"; \
	 echo "$$verdict formal scheduler-split$$note (see $(SPLIT_BUILD).log)" | tee $(RESULTS)/formal-split.txt
	@$(CHECK_RESULTS) $(RESULTS)/formal-split.txt
