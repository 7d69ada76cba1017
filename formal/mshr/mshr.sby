# =============================================================================
# mshr.sby : per-line order of the MSHR lists and pending buffer
# =============================================================================

# small and quiet are proofs by k-induction at four and two MSHRs, quiet with
# the stash share, storm bounds the service wait from reset with every source
# but the stash active, reach covers the deep cases at two MSHRs, and full
# checks the shipped sizes for eight cycles from reset

[tasks]
small
reach
quiet
storm
full

[options]
small: mode prove
small: depth 8
reach: mode cover
reach: depth 22
reach: vcd off
quiet: mode prove
quiet: depth 18
storm: mode bmc
storm: depth 28
full: mode bmc
full: depth 8

[engines]
reach: smtbmc --nomem bitwuzla
quiet: smtbmc --nomem yices
storm: abc bmc3
small: smtbmc --nomem bitwuzla
full: smtbmc --nomem bitwuzla

[script]
plugin -i slang
~full: exec -- sed -f small.sed hly_pkg.sv > hly_pkg_small.sv
~full: exec -- sed -f small.sed hly_slice_pipe_pkg.sv > hly_slice_pipe_pkg_small.sv
~small: exec -- sed -f tiny.sed hly_pkg.sv > hly_pkg_tiny.sv
~small: exec -- sed -f tiny.sed hly_slice_pipe_pkg.sv > hly_slice_pipe_pkg_tiny.sv
small: read_slang -D SYNTHESIS -D FORMAL --top hly_slice_mshr_formal hly_pkg_small.sv hly_slice_pipe_pkg_small.sv hly_arb.sv hly_rf_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv hly_slice_mshr.sv hly_slice_pend.sv hly_slice_fix.sv hly_slice_mshr_formal.sv
reach: read_slang -D SYNTHESIS -D FORMAL --top hly_slice_mshr_formal -G LINE_SEL_W=1 hly_pkg_tiny.sv hly_slice_pipe_pkg_tiny.sv hly_arb.sv hly_rf_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv hly_slice_mshr.sv hly_slice_pend.sv hly_slice_fix.sv hly_slice_mshr_formal.sv
quiet: read_slang -D SYNTHESIS -D FORMAL -D PROGRESS -D QUIET -D SHARE --top hly_slice_mshr_formal -G LINE_SEL_W=1 -G SERVE_BOUND=16 -G GAP=12 hly_pkg_tiny.sv hly_slice_pipe_pkg.sv hly_arb.sv hly_rf_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv hly_slice_mshr.sv hly_slice_pend.sv hly_slice_fix.sv hly_slice_mshr_formal.sv
storm: read_slang -D SYNTHESIS -D FORMAL -D PROGRESS -D STORM --top hly_slice_mshr_formal -G LINE_SEL_W=1 -G SERVE_BOUND=14 hly_pkg_tiny.sv hly_slice_pipe_pkg_tiny.sv hly_arb.sv hly_rf_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv hly_slice_mshr.sv hly_slice_pend.sv hly_slice_fix.sv hly_slice_mshr_formal.sv
full: read_slang -D SYNTHESIS -D FORMAL --top hly_slice_mshr_formal hly_pkg.sv hly_slice_pipe_pkg.sv hly_arb.sv hly_rf_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv hly_slice_mshr.sv hly_slice_pend.sv hly_slice_fix.sv hly_slice_mshr_formal.sv
prep -top hly_slice_mshr_formal

[files]
../../rtl/pkg/hly_pkg.sv
../../rtl/slice/hly_slice_pipe_pkg.sv
../../rtl/common/hly_arb.sv
../../rtl/common/hly_rf_1r1w.sv
../../rtl/common/macros/fakeregfile_32x46.sv
../../rtl/common/macros/fakeregfile_64x64.sv
../../rtl/common/macros/fakeregfile_128x64.sv
../../rtl/slice/hly_slice_mshr.sv
../../rtl/slice/hly_slice_pend.sv
../../rtl/slice/hly_slice_fix.sv
hly_slice_mshr_formal.sv
small.sed
tiny.sed
