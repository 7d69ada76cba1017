`verilator_config
// ============================================================================
// waivers.vlt : lint waivers, each with its reason
// ============================================================================

// Crossbar and memory port: FIFO fill counts they do not need stay open
lint_off -rule PINCONNECTEMPTY -file "*rtl/xbar/*.sv"
lint_off -rule PINCONNECTEMPTY -file "*rtl/mem/*.sv"

// Crossbar and memory port: each reads only its own fields of the settings
lint_off -rule UNUSEDSIGNAL -file "*rtl/xbar/*.sv" -match "*'i_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mem/*.sv" -match "*'i_cfg'*"

// Registers: PPROT and the byte address bits 1:0 are ignored by the specification
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/hly_regs.sv" -match "*'i_apb_pprot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/hly_regs.sv" -match "*'i_apb_paddr'*"

// Slice: reads only its own fields of the settings, and write-back errors are logged by the memory port
lint_off -rule UNUSEDSIGNAL -file "*rtl/slice/hly_slice.sv" -match "*'i_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slice/hly_slice_wbb.sv" -match "*'i_wr_ack'*"

// Package: constants of the named configurations and of units not yet built serve the testbench and later units
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/hly_pkg.sv"

// Top: the maintenance engine is not built, so the register unit's maintenance command
// has no reader yet
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/hly_llc.sv"

// Stash back end: queue fill counts stay open where credits bound the queues, and
// acknowledgements of full-line writes carry no data
lint_off -rule PINCONNECTEMPTY -file "*rtl/stash/hly_stash_issue.sv"
lint_off -rule PINCONNECTEMPTY -file "*rtl/stash/hly_stash_retire.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/stash/hly_stash_rec.sv" -match "*'i_rsp'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/stash/hly_stash_retire.sv" -match "*'i_rsp'*"
