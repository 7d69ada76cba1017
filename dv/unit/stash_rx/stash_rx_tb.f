// ============================================================================
// stash_rx_tb.f : stash receiver testbench
// ============================================================================

-f rtl/common/common.f
-f rtl/common/macros/macros.f
rtl/stash/hly_stash_crc_pkg.sv
rtl/stash/hly_stash_crc.sv
rtl/stash/hly_stash_stage.sv
rtl/stash/hly_stash_rx.sv
+incdir+dv/unit/stash_rx
dv/unit/stash_rx/tb_stash_rx.sv
