rtl/slice/hly_slice_pkg.sv
rtl/slice/hly_secded_enc.sv
rtl/slice/hly_secded_dec.sv
rtl/slice/hly_slice_tag_ram.sv
rtl/slice/hly_slice_state_rf.sv
rtl/slice/hly_slice_data_ram.sv
