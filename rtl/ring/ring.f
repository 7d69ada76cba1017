// ============================================================================
// ring.f : ring manager
// ============================================================================

rtl/ring/hly_ring_ptr.sv
rtl/ring/hly_ring_mgr.sv
