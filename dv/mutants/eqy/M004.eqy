# M004.eqy : host AX decoder with the mutated reset value of seen_r
# Both copies start in their own reset state. seen_r and clear_r are left
# unmatched, so their logic is compared sequentially from that state.

[gold]
read_slang -D SYNTHESIS --top hly_host_ax gold/rtl/pkg/hly_pkg.sv gold/rtl/host/hly_host_pkg.sv gold/rtl/common/hly_win_decode.sv gold/rtl/host/hly_host_skid.sv gold/rtl/host/hly_host_ax.sv
prep -top hly_host_ax
setattr -set init 1'b0 w:seen_r w:clear_r

[gate]
read_slang -D SYNTHESIS --top hly_host_ax gate/rtl/pkg/hly_pkg.sv gate/rtl/host/hly_host_pkg.sv gate/rtl/common/hly_win_decode.sv gate/rtl/host/hly_host_skid.sv gate/rtl/host/hly_host_ax.sv
prep -top hly_host_ax
setattr -set init 1'b1 w:seen_r
setattr -set init 1'b0 w:clear_r

[match *]
gold-nomatch seen_r
gold-nomatch clear_r
gate-nomatch seen_r
gate-nomatch clear_r

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
engine abc pdr
depth 20
