// ============================================================================
// common.f : package and shared building blocks
// ============================================================================

rtl/pkg/hly_pkg.sv
rtl/common/hly_fifo.sv
rtl/common/hly_fifo_reg.sv
rtl/common/hly_credit.sv
rtl/common/hly_arb.sv
rtl/common/hly_win_decode.sv
rtl/common/hly_sram_sp.sv
rtl/common/hly_rf_1r1w.sv
rtl/common/hly_fifo_rf.sv
