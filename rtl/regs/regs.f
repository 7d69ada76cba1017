// ============================================================================
// regs.f : registers and event unit
// ============================================================================

rtl/regs/hly_regs_pkg.sv
rtl/regs/hly_regs_errlog.sv
rtl/regs/hly_regs_commit.sv
rtl/regs/hly_regs_wmark.sv
rtl/regs/hly_regs_check.sv
rtl/regs/hly_regs_ring.sv
rtl/regs/hly_regs_cap.sv
rtl/regs/hly_regs.sv
rtl/regs/hly_events.sv
