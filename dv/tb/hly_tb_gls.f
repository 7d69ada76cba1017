// ============================================================================
// hly_tb_gls.f : top-level testbench on a gate-level netlist
// ============================================================================

rtl/pkg/hly_pkg.sv
-f rtl/common/macros/macros.f
-f dv/tb/hly_tb_bench.f
+define+HLY_TB_NETLIST
dv/tb/hly_tb.sv
