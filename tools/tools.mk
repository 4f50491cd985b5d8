# =============================================================================
# tools.mk : team tool commands for elaboration, synthesis and layout
# =============================================================================

TOOLS_INCLUDED := 1

# Elaboration sets: name, file list, top
ELAB_SETS ?= full:rtl/gdc_full.f:gdc_top

# Macro models are trusted and not judged
ELAB_MACROS := $(foreach model,$(wildcard dv/ram/*.sv),--ours $(model))
ELAB        := gatesyn lint --rules chip --no-latches -D GDC_MACROS $(ELAB_MACROS)

# Four-state simulator for the reset-from-X and random-start runs
SIM4 := poppy sim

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

synth pnr:
	@echo "fail $@: the $@ flow is not set up yet"; exit 1
