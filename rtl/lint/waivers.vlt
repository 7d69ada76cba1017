`verilator_config
// ============================================================================
// waivers.vlt : lint waivers, each with its reason
// ============================================================================

// Crossbar and memory port: FIFO fill counts they do not need stay open
lint_off -rule PINCONNECTEMPTY -file "*rtl/xbar/*.sv"
lint_off -rule PINCONNECTEMPTY -file "*rtl/mem/*.sv"

// Memory port: each part reads only its own fields of the settings
lint_off -rule UNUSEDSIGNAL -file "*rtl/mem/*.sv" -match "*'i_cfg'*"

// Slice: write-back errors are logged by the memory port
lint_off -rule UNUSEDSIGNAL -file "*rtl/slice/hly_slice_wbb.sv" -match "*'i_wr_ack'*"

// Packages: a unit's view of shared state takes only the fields that the unit reads
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/hly_pkg.sv" -match "*function variable*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/hly_regs_pkg.sv" -match "*function variable*"

// Package: the sizes of the named builds serve the testbenches, and the maintenance error
// source and the interrupt cause count complete the register map without an RTL reader
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/hly_pkg.sv"

// Stash back end: queue fill counts stay open where credits bound the queues, and
// the retirement reads only the tag of an acknowledgement
lint_off -rule PINCONNECTEMPTY -file "*rtl/stash/hly_stash_issue.sv"
lint_off -rule PINCONNECTEMPTY -file "*rtl/stash/hly_stash_retire.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/stash/hly_stash_retire.sv" -match "*'i_rsp'*"
