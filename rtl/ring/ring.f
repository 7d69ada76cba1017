// ============================================================================
// ring.f : ring manager
// ============================================================================

rtl/ring/hly_ring_pkg.sv
rtl/ring/hly_ring_ptr.sv
rtl/ring/hly_ring_edge.sv
rtl/ring/hly_ring_space.sv
rtl/ring/hly_ring_decide.sv
rtl/ring/hly_ring_retire.sv
rtl/ring/hly_ring_seg.sv
rtl/ring/hly_ring_mgr.sv
