// ============================================================================
// slice_smoke.f : slice smoke test
// ============================================================================

-f rtl/common/common.f
-f rtl/common/macros/macros.f
-f rtl/slice/slice.f
dv/unit/slice_smoke/slice_smoke_tb.sv
