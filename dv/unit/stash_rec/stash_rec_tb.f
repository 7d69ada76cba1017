// ============================================================================
// stash_rec_tb.f : stash back end testbench
// ============================================================================

-f rtl/common/common.f
-f rtl/common/macros/macros.f
rtl/regs/hly_regs_pkg.sv
rtl/stash/hly_stash_stage.sv
rtl/stash/hly_stash_rec_pkg.sv
rtl/stash/hly_stash_count.sv
rtl/stash/hly_stash_issue.sv
rtl/stash/hly_stash_retire.sv
rtl/stash/hly_stash_rec.sv
dv/unit/stash_rec/tb_stash_rec.sv
