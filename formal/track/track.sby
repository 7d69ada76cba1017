# =============================================================================
# track.sby : tracker classification against the table, two channels
# =============================================================================

# Unbounded proofs by k-induction of depth 8: WINDOW 4 with 6-bit sequences
# and WINDOW 8 with 7-bit sequences

[tasks]
window4
window8

[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
plugin -i slang
window4: read_slang -D SYNTHESIS -D FORMAL --top hly_stash_track_formal -G WINDOW=4 -G SEQ_WIDTH=6 hly_pkg.sv hly_regs_pkg.sv hly_stash_track.sv hly_stash_track_formal.sv
window8: read_slang -D SYNTHESIS -D FORMAL --top hly_stash_track_formal -G WINDOW=8 -G SEQ_WIDTH=7 hly_pkg.sv hly_regs_pkg.sv hly_stash_track.sv hly_stash_track_formal.sv
prep -top hly_stash_track_formal

[files]
../../rtl/pkg/hly_pkg.sv
../../rtl/regs/hly_regs_pkg.sv
../../rtl/stash/hly_stash_track.sv
hly_stash_track_formal.sv
