# =============================================================================
# formal.mk : SymbiYosys proofs at the formal size
# =============================================================================

RESULTS        ?= $(BUILD)/results
FORMAL_BUILD   := $(BUILD)/formal
FORMAL_TIMEOUT ?= 1500

# Proof set and task of every run
FORMAL_RUNS ?= record_fifo:prove \
               record_fifo:cover \
               output:prove \
               issue:bmc \
               issue:reach \
               issue:flight \
               scheduler:bmc \
               scheduler:flight \
               scheduler:admitted \
               scheduler:scenario \
               scheduler:reach

# Deeper bounded runs, too slow for every merge and kept out of make formal
FORMAL_DEEP_RUNS    ?= scheduler:admitted_deep
FORMAL_DEEP_TIMEOUT ?= 3600

FORMAL_TARGETS      := $(foreach run,$(FORMAL_RUNS),formal-$(subst :,-,$(run)))
FORMAL_DEEP_TARGETS := $(foreach run,$(FORMAL_DEEP_RUNS),formal-$(subst :,-,$(run)))

.PHONY: formal formal-deep $(FORMAL_TARGETS) $(FORMAL_DEEP_TARGETS)

$(FORMAL_DEEP_TARGETS): FORMAL_TIMEOUT = $(FORMAL_DEEP_TIMEOUT)

# A run passes when the tool reports its expected result, so a timeout fails it
$(FORMAL_TARGETS) $(FORMAL_DEEP_TARGETS): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@if timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_BUILD)/$* \
	     formal/$(word 1,$(subst -, ,$*)).sby $(word 2,$(subst -, ,$*)) \
	     > $(FORMAL_BUILD)/$*.log 2>&1; \
	then echo "pass formal $*" > $(FORMAL_BUILD)/$*.result; \
	else echo "fail formal $* (see $(FORMAL_BUILD)/$*.log)" > $(FORMAL_BUILD)/$*.result; fi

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
