// ============================================================================
// xbar_tb.f : crossbar testbench
// ============================================================================

-f rtl/common/common.f
-f rtl/xbar/xbar.f
dv/unit/xbar/xbar_tb.sv
