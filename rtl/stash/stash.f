// ============================================================================
// stash.f : stash ingress
// ============================================================================

rtl/stash/hly_stash_crc_pkg.sv
rtl/stash/hly_stash_crc.sv
rtl/stash/hly_stash_stage.sv
rtl/stash/hly_stash_rx.sv
rtl/stash/hly_stash_track.sv
rtl/stash/hly_stash_rec_pkg.sv
rtl/stash/hly_stash_count.sv
rtl/stash/hly_stash_issue.sv
rtl/stash/hly_stash_retire.sv
rtl/stash/hly_stash_rec.sv
rtl/stash/hly_stash.sv
