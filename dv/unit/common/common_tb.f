// ============================================================================
// common_tb.f : FIFO, credit, arbiter and RAM wrapper tests
// ============================================================================

-f rtl/common/common.f
-f rtl/common/macros/macros.f
dv/unit/common/tb_fifo_check.sv
dv/unit/common/tb_arb_check.sv
dv/unit/common/tb_sram_check.sv
dv/unit/common/tb_rf_check.sv
dv/unit/common/tb_misc.sv
dv/unit/common/tb_fifo.sv
dv/unit/common/tb_arb.sv
dv/unit/common/tb_ram.sv
