// ============================================================================
// slice.f : cache slice
// ============================================================================

rtl/slice/hly_slice_pkg.sv
rtl/slice/hly_secded_enc.sv
rtl/slice/hly_secded_dec.sv
rtl/slice/hly_slice_tag_ram.sv
rtl/slice/hly_slice_state_rf.sv
rtl/slice/hly_slice_data_ram.sv
rtl/slice/hly_slice_arrays.sv
rtl/slice/hly_slice_pipe_pkg.sv
rtl/slice/hly_slice_rrip.sv
rtl/slice/hly_slice_pend.sv
rtl/slice/hly_slice_mshr.sv
rtl/slice/hly_slice_wbb.sv
rtl/slice/hly_slice_fix.sv
rtl/slice/hly_slice_scrub.sv
rtl/slice/hly_slice_walk.sv
rtl/slice/hly_slice_window.sv
rtl/slice/hly_slice_issue.sv
rtl/slice/hly_slice_decide.sv
rtl/slice/hly_slice_pipe.sv
rtl/slice/hly_slice_rsp_q.sv
rtl/slice/hly_slice.sv
