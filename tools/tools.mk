# =============================================================================
# tools.mk : commands of the team's synthesis, layout and simulation tools
# =============================================================================

# Simulator: a run ends at its ERROR_LIMIT-th error or failed assertion
SIM_CMD      := poppy sim --cache $(abspath $(BUILD))/sim-cache --stop-after-errors $(ERROR_LIMIT)
SIM_RANDOM   := --two-state=random:RANDOM_SEED --two-state-module RANDOM_MODULE

# The list's runs build in their own thread. With two cores the background
# build cost more processor time than it saved on all but the longest tests.
test: SIM_CMD += --build-threads 0

# A list entry's own error limit, given after SIM_CMD's and so taking its place
SIM_ERRORS   := --stop-after-errors ERROR_COUNT

# Synthesis read-in check
ELAB_CMD     := gatesyn lint --rules chip --no-latches

# Synthesis and layout
SYNTH_CMD    := gatesyn
SYNTH_RUN    := tools/synth.sh
PNR_EXE      := /usr/local/bin/laypnr

# The clock tree and later timing repair keep all skew within 60 ps. Without
# the bound, skew spent on the setup of the slice's issue-to-pipe paths came
# back as hold padding on nets those paths share, and they missed setup.
PNR_CTS_ARGS := -max_skew 60
EQ_CMD       := eqcheck

# Layout build: netlist and references, equivalence run
LAYOUT_SYNTH_RUN := tools/layout_synth.sh
EQ_RUN           := tools/layout_eqcheck.sh

# Gate-level simulation: timing checks off, cell models as library files
GLS_SIM_CMD       = $(SIM_CMD) -nospecify $(foreach m,$(GLS_CELL_MODELS),-v $(m))

# Simulator lines that differ between a netlist log and its RTL log. The
# time-unit warning names the first such element, a netlist module in one run
# and the package in the other. Only the RTL run starts from random values.
GLS_LOG_DROP      = --both ': warning: [A-Za-z_][A-Za-z_0-9$$]* has no time unit, while other elements have one \[row 10\]$$' \
                    --rtl '^poppy: note: --two-state is a trial in this release$$'

# Presence of the tools that CI runs
.PHONY: tools-check
tools-check:
	@for t in poppy gatesyn; do command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; done

# Macro models are trusted and read as black boxes by the elaboration check
ELAB_MACROS   = $(foreach m,$(MACRO_FILES),--ours $(m))

# The equivalence target under the checker's own name
.PHONY: eqcheck
eqcheck: equiv
