// ============================================================================
// mem.f : memory port
// ============================================================================

rtl/mem/hly_mem_pkg.sv
rtl/mem/hly_mem_bw_bucket.sv
rtl/mem/hly_mem_bw.sv
rtl/mem/hly_mem_coal.sv
rtl/mem/hly_mem_rd.sv
rtl/mem/hly_mem_wr_ack.sv
rtl/mem/hly_mem_wr_err.sv
rtl/mem/hly_mem_wr.sv
rtl/mem/hly_mem_port.sv
