# M019.eqy : way state array with the mutated hold of init_set_r
# Both copies start in their reset state. The walk registers and their next
# states are left unmatched, so their logic is compared sequentially from
# that state. The array is built with 32 sets, so that it stays in flops.

[gold]
read_slang -D SYNTHESIS -G SETS=32 --top hly_slice_state_rf gold/rtl/pkg/hly_pkg.sv gold/rtl/slice/hly_slice_pkg.sv gold/rtl/slice/hly_secded_enc.sv gold/rtl/slice/hly_secded_dec.sv gold/rtl/common/hly_rf_1r1w.sv gold/rtl/slice/hly_slice_state_rf.sv
prep -top hly_slice_state_rf
setattr -set init 1'b0 w:init_done_r
setattr -set init 5'b0 w:init_set_r

[gate]
read_slang -D SYNTHESIS -G SETS=32 --top hly_slice_state_rf gate/rtl/pkg/hly_pkg.sv gate/rtl/slice/hly_slice_pkg.sv gate/rtl/slice/hly_secded_enc.sv gate/rtl/slice/hly_secded_dec.sv gate/rtl/common/hly_rf_1r1w.sv gate/rtl/slice/hly_slice_state_rf.sv
prep -top hly_slice_state_rf
setattr -set init 1'b0 w:init_done_r
setattr -set init 5'b0 w:init_set_r

[match *]
gold-nomatch init_done_r
gold-nomatch init_set_r
gold-nomatch init_set_nxt
gold-nomatch init_done_nxt
gate-nomatch init_done_r
gate-nomatch init_set_r
gate-nomatch init_set_nxt
gate-nomatch init_done_nxt

# The write address and the done flag share the walk registers, so they are
# compared in one partition
[collect *]
group o_init_done u_rf.i_waddr

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
engine abc pdr
depth 40
