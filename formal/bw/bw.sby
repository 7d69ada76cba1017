# =============================================================================
# bw.sby : bandwidth bucket at small widths
# =============================================================================

# A 7-bit count with 2 fraction bits, a 2-bit RATE, a 3-bit BURST and an
# overshoot of 5 lines over 3 reads in flight. The prove task is unbounded
# (PDR), and the bmc task runs the same model from reset.

[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 40

[engines]
prove: abc pdr
bmc: smtbmc yices

[script]
plugin -i slang
read_slang -D SYNTHESIS -D FORMAL --top hly_mem_bw_formal hly_pkg.sv hly_mem_bw_bucket.sv hly_mem_bw_formal.sv
prep -top hly_mem_bw_formal

[files]
../../rtl/pkg/hly_pkg.sv
../../rtl/mem/hly_mem_bw_bucket.sv
hly_mem_bw_formal.sv
