# =============================================================================
# ring_ptr.sby : proof of the ring pointer arithmetic at small sizes
# =============================================================================
# The pointer module has no state, so a two-step induction is a complete
# proof. The sizes are a 6-bit offset, a 2-bit size in units of 16 entries,
# segment shifts of 0 to 4 and bursts of up to 15 lines.

[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 4

[engines]
smtbmc yices

[script]
read_slang --top hly_ring_ptr_prove hly_ring_ptr.sv hly_ring_ptr_prove.sv
prep -top hly_ring_ptr_prove

[files]
../../rtl/ring/hly_ring_ptr.sv
hly_ring_ptr_prove.sv
