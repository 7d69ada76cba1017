# =============================================================================
# bw_vec.sby : regulator vectors against a reference bucket
# =============================================================================

# prove and parts8 are unbounded (PDR) at a 7-bit count with 2 fraction bits,
# a 2-bit RATE, a 3-bit BURST and an overshoot of 5 lines, over two and eight
# partitions. reach covers the deep cases at two partitions, and full runs the
# shipped widths at two partitions for 15 cycles from reset.

[tasks]
prove
parts8
reach
full

[options]
prove: mode prove
parts8: mode prove
reach: mode cover
reach: depth 40
full: mode bmc
full: depth 16

[engines]
prove: abc pdr
parts8: abc pdr
reach: smtbmc yices
full: smtbmc bitwuzla

[script]
plugin -i slang
exec -- sed -f narrow.sed hly_pkg.sv > hly_pkg_parts8.sv
exec -- sed -f two.sed hly_pkg_parts8.sv > hly_pkg_small.sv
exec -- sed -f two.sed hly_pkg.sv > hly_pkg_wide.sv
prove: read_slang -D SYNTHESIS -D FORMAL --top hly_mem_bw_vec_formal hly_pkg_small.sv hly_mem_bw_bucket.sv hly_mem_bw.sv hly_mem_bw_vec_formal.sv
parts8: read_slang -D SYNTHESIS -D FORMAL --top hly_mem_bw_vec_formal hly_pkg_parts8.sv hly_mem_bw_bucket.sv hly_mem_bw.sv hly_mem_bw_vec_formal.sv
reach: read_slang -D SYNTHESIS -D FORMAL -D COVER --top hly_mem_bw_vec_formal hly_pkg_small.sv hly_mem_bw_bucket.sv hly_mem_bw.sv hly_mem_bw_vec_formal.sv
full: read_slang -D SYNTHESIS -D FORMAL --top hly_mem_bw_vec_formal hly_pkg_wide.sv hly_mem_bw_bucket.sv hly_mem_bw.sv hly_mem_bw_vec_formal.sv
prep -top hly_mem_bw_vec_formal

[files]
../../rtl/pkg/hly_pkg.sv
../../rtl/mem/hly_mem_bw_bucket.sv
../../rtl/mem/hly_mem_bw.sv
hly_mem_bw_vec_formal.sv
narrow.sed
two.sed
