# ==============================================================================
# tools.mk : simulator and synthesis lint commands
# ==============================================================================

SIM_RUN := tools/run_sim.sh

.PHONY: check-flow-tools elab-common

check-flow-tools:
	@$(call need,poppy)
	@$(call need,gatesyn)

# ==============================================================================
# Synthesis lint
# ==============================================================================

# Refuses latches, combinational loops, and undriven or multiply driven nets
GATESYN_LINT := gatesyn lint --rules chip --no-latches

elab: elab-common $(addprefix elab-,$(BUILDS))

elab-common:
	@$(call need,gatesyn)
	for module in $(COMMON_MODULES); do \
	  $(GATESYN_LINT) --top $$module -f $(COMMON_LIST); \
	done

$(addprefix elab-,$(BUILDS)): elab-%:
	@$(call need,gatesyn)
	$(GATESYN_LINT) --top $(TOP) -f $(FILE_LIST_$*)
include tools/synth.mk
include tools/pnr.mk
