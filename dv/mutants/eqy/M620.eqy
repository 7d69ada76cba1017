# M620.eqy : slice issue stage without the gate of the stash slot hold
# The registers are matched, so every output and next state is compared as
# logic of the same state. The candidate records, their checks and the hold
# are left unmatched, so that the lookup slot check and the hold meet in one
# partition. Built at the test size of 64 sets.

[gold]
read_slang -D SYNTHESIS -G SETS=64 --top hly_slice_issue gold/rtl/pkg/hly_pkg.sv gold/rtl/slice/hly_slice_pkg.sv gold/rtl/slice/hly_slice_pipe_pkg.sv gold/rtl/common/hly_arb.sv gold/rtl/slice/hly_slice_issue.sv
prep -top hly_slice_issue

[gate]
read_slang -D SYNTHESIS -G SETS=64 --top hly_slice_issue gate/rtl/pkg/hly_pkg.sv gate/rtl/slice/hly_slice_pkg.sv gate/rtl/slice/hly_slice_pipe_pkg.sv gate/rtl/common/hly_arb.sv gate/rtl/slice/hly_slice_issue.sv
prep -top hly_slice_issue

[match *]
gold-nomatch cand*
gold-nomatch slot_*
gold-nomatch fix_ok
gold-nomatch fill_ok
gold-nomatch replay_ok
gate-nomatch cand*
gate-nomatch slot_*
gate-nomatch fix_ok
gate-nomatch fill_ok
gate-nomatch replay_ok

[strategy sat]
use sat
depth 1
