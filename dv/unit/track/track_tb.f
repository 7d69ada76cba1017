// ============================================================================
// track_tb.f : sequence tracker testbench
// ============================================================================

rtl/pkg/hly_pkg.sv
rtl/regs/hly_regs_pkg.sv
rtl/stash/hly_stash_track.sv
+incdir+dv/unit/track
dv/unit/track/tb_track.sv
