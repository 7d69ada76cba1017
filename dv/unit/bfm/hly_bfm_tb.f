// ============================================================================
// hly_bfm_tb.f : self-test of the bus-functional models
// ============================================================================

dv/bfm/hly_mem_img_pkg.sv
dv/bfm/hly_mem_bfm.sv
dv/bfm/hly_apb_bfm.sv
dv/unit/bfm/hly_bfm_tb.sv
