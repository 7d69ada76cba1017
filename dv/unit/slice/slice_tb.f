// ============================================================================
// slice_tb.f : slice testbench
// ============================================================================

-f rtl/common/common.f
-f rtl/common/macros/macros.f
-f rtl/slice/slice.f
+incdir+dv/unit/slice
dv/unit/slice/tb_slice_pkg.sv
dv/unit/slice/tb_slice_mem.sv
dv/unit/slice/tb_slice.sv
