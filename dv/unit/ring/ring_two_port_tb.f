// ============================================================================
// ring_two_port_tb.f : ring manager testbench with both stash ports
// ============================================================================

-f rtl/common/common.f
-f rtl/common/macros/macros.f
-f rtl/regs/regs.f
-f rtl/ring/ring.f
+incdir+dv/unit/ring
dv/unit/ring/tb_ring_two_port.sv
