// ============================================================================
// hly_tb.f : top-level testbench on the RTL
// ============================================================================

-f rtl/hly_llc.f
-f rtl/common/macros/macros.f
-f dv/tb/hly_tb_bench.f
dv/tb/hly_tb_issue_stats.sv
dv/tb/hly_tb_cover.sv
dv/tb/hly_tb_grants.sv
dv/tb/hly_tb.sv
