// ============================================================================
// capture_model.f : trigger capture checks of the reference model
// ============================================================================

dv/model/hly_model.c
dv/unit/capture_model/capture_model_test.c
dv/unit/capture_model/capture_model_tb.sv
