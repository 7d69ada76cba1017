// ============================================================================
// maint_tb.f : maintenance engine testbench
// ============================================================================

-f rtl/common/common.f
rtl/regs/hly_regs_pkg.sv
-f rtl/maint/maint.f
dv/unit/maint/tb_maint.sv
