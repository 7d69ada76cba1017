// ============================================================================
// events_tb.f : event unit testbench
// ============================================================================

-f rtl/common/common.f
-f rtl/regs/regs.f
dv/unit/regs/tb_events_check.sv
dv/unit/regs/tb_events.sv
