// ============================================================================
// ring_ptr_tb.f : ring pointer arithmetic testbench
// ============================================================================

rtl/ring/hly_ring_ptr.sv
formal/ring/hly_ring_ptr_prove.sv
dv/unit/ring/tb_ring_ptr.sv
