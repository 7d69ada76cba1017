// ============================================================================
// xbar.f : crossbar
// ============================================================================

rtl/xbar/hly_xbar_queue.sv
rtl/xbar/hly_xbar.sv
