// ============================================================================
// hly_tb_full.f : top-level testbench at full size
// ============================================================================

+define+HLY_TB_SETS=512
-f dv/tb/hly_tb.f
