// ============================================================================
// host_smoke.f : host port smoke test
// ============================================================================

-f rtl/common/common.f
-f rtl/common/macros/macros.f
-f rtl/host/host.f
dv/unit/host_smoke/host_smoke_tb.sv
