// ============================================================================
// maint.f : maintenance engine
// ============================================================================

rtl/maint/hly_maint.sv
