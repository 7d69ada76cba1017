# =============================================================================
# seg.sby : capture segment state of two rings
# =============================================================================

# prove is a k-induction of depth 4 at two rings and 16 segments, and reach
# covers locks, refusals and the trigger burst that is also the end burst

[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 24

[engines]
smtbmc yices

[script]
plugin -i slang
exec -- sed -f small.sed hly_pkg.sv > hly_pkg_small.sv
read_slang -D SYNTHESIS -D FORMAL --top hly_ring_seg_formal hly_pkg_small.sv hly_regs_pkg.sv hly_ring_pkg.sv hly_ring_edge.sv hly_ring_seg.sv hly_ring_seg_formal.sv
prep -top hly_ring_seg_formal

[files]
../../rtl/pkg/hly_pkg.sv
../../rtl/regs/hly_regs_pkg.sv
../../rtl/ring/hly_ring_pkg.sv
../../rtl/ring/hly_ring_edge.sv
../../rtl/ring/hly_ring_seg.sv
hly_ring_seg_formal.sv
small.sed
