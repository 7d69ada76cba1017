// ============================================================================
// slice_arrays.f : SECDED codec and slice array tests
// ============================================================================

-f rtl/common/common.f
-f rtl/common/macros/macros.f
rtl/slice/hly_slice_pkg.sv
rtl/slice/hly_secded_enc.sv
rtl/slice/hly_secded_dec.sv
rtl/slice/hly_slice_tag_ram.sv
rtl/slice/hly_slice_state_rf.sv
rtl/slice/hly_slice_data_ram.sv
dv/unit/slice_arrays/secded_check.sv
dv/unit/slice_arrays/array_check.sv
dv/unit/slice_arrays/tb_slice_arrays.sv
