# =============================================================================
# config.mk : OpenROAD-flow-scripts settings of the layout build
# =============================================================================

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

export PLATFORM            = asap7
export DESIGN_NAME         = hly_llc
export DESIGN_NICKNAME     = hly_llc_layout

# The netlist comes from the team's synthesis run (make pnr), so the flow's
# own synthesis step only copies it
export SYNTH_NETLIST_FILES ?= $(LAYOUT_NETLIST)
export VERILOG_FILES        = $(SYNTH_NETLIST_FILES)
export SDC_FILE             = $(SYN_DIR)/hly_llc_layout.sdc

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------

# Only the RAM macros that the netlist instantiates are read
LAYOUT_MACROS := $(sort $(shell grep -ohE '^\s*fake(ram|regfile)[0-9a-z_]+' $(SYNTH_NETLIST_FILES)))

export ADDITIONAL_LEFS  = $(foreach m,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY  = fake.*
# The halo leaves channels of 10 um between macros, through which the wires
# of the units around them must pass
export MACRO_PLACE_HALO = 5 5

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# The build has about a million cells. Routability-driven global placement is
# left off to keep the run within the time and memory of a shared machine.
# Placement is timing-driven because the long paths of the build are wires
# between units that lie far apart on the die.
export GPL_TIMING_DRIVEN      = 1
export GPL_ROUTABILITY_DRIVEN = 0
export SKIP_LAST_GASP         = 1

# Synthesis meets the clock by its own estimate of the layout, so the
# floorplan only takes out its buffers instead of a full timing repair
export REMOVE_ABC_BUFFERS     = 1

# Hold is repaired for the last time on global routes. Paths that met hold
# there with 20 ps in hand have lost up to 23 ps once routed and extracted,
# so the margin is 40 ps.
export HOLD_SLACK_MARGIN = 40

# The units stay modules with the ports of the text from synthesis to the
# routed netlist, so that the equivalence check can prove them one by one.
# The hook keeps the flow's buffers and rebuilt logic off the unit ports.
export OPENROAD_HIERARCHICAL = 1
export PRE_FLOORPLAN_TCL     = $(SYN_DIR)/../tools/keep_modules.tcl

# Pin edges of the wide buses
export IO_CONSTRAINTS = $(SYN_DIR)/io_pins.tcl

# From clock tree synthesis on, the ports are timed from the built tree, and
# the reset, which placement has buffered by then, joins them
export PRE_CTS_TCL = $(SYN_DIR)/port_reference.tcl

# Slack by corner, areas and cell counts for the summary
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/corner_report.tcl

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------

export NUM_CORES = 4
