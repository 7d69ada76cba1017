// ============================================================================
// hly_mem_port_tb.f : memory port testbench
// ============================================================================

-f rtl/common/common.f
-f rtl/common/macros/macros.f
-f rtl/mem/mem.f
+incdir+dv/unit/mem
dv/bfm/hly_mem_img_pkg.sv
dv/bfm/hly_mem_bfm.sv
dv/unit/mem/hly_mem_order_pkg.sv
dv/unit/mem/hly_mem_port_tb.sv
