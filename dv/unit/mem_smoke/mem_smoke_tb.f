// ============================================================================
// mem_smoke_tb.f : memory port smoke test
// ============================================================================

-f rtl/common/common.f
-f rtl/common/macros/macros.f
-f rtl/mem/mem.f
dv/bfm/hly_mem_img_pkg.sv
dv/bfm/hly_mem_bfm.sv
dv/unit/mem_smoke/mem_smoke_tb.sv
