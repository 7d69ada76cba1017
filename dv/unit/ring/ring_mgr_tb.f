// ============================================================================
// ring_mgr_tb.f : ring manager testbench
// ============================================================================

-f rtl/common/common.f
-f rtl/common/macros/macros.f
-f rtl/regs/regs.f
-f rtl/ring/ring.f
+incdir+dv/unit/ring
dv/unit/ring/tb_ring_mgr.sv
