// ============================================================================
// hly_model_tb.f : self-test of the reference model
// ============================================================================

dv/bfm/hly_mem_img_pkg.sv
dv/model/hly_model_pkg.sv
dv/model/hly_model.c
dv/unit/model/hly_model_tb.sv
