// ============================================================================
// hly_tb_layout.f : top-level testbench on the layout build
// ============================================================================

+define+HLY_TB_SLICES=2
+define+HLY_TB_SETS=64
-f dv/tb/hly_tb.f
