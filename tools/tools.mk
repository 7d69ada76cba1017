# =============================================================================
# tools.mk : commands of the team's synthesis, layout and simulation tools
# =============================================================================

# Simulator
SIM_CMD      := poppy sim --cache $(abspath $(BUILD))/sim-cache
SIM_RANDOM   := --two-state=random:RANDOM_SEED --two-state-module RANDOM_MODULE

# Synthesis read-in check
ELAB_CMD     := gatesyn lint --rules chip --no-latches

# Synthesis and layout
SYNTH_CMD    := gatesyn
SYNTH_RUN    := tools/synth.sh
PNR_EXE      := /usr/local/bin/laypnr
EQ_CMD       := eqcheck

# Presence of the tools that CI runs
.PHONY: tools-check
tools-check:
	@for t in poppy gatesyn; do command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; done

# Macro models are trusted and read as black boxes by the elaboration check
ELAB_MACROS   = $(foreach m,$(MACRO_FILES),--ours $(m))
