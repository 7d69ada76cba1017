// ============================================================================
// regs_tb.f : register unit testbench
// ============================================================================

-f rtl/common/common.f
-f rtl/regs/regs.f
dv/unit/regs/tb_regs.sv
