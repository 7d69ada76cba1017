// ============================================================================
// mem_bw_tb.f : bandwidth bucket wrapper in simulation
// ============================================================================

rtl/pkg/hly_pkg.sv
rtl/mem/hly_mem_bw_bucket.sv
formal/bw/hly_mem_bw_formal.sv
dv/unit/mem_bw/mem_bw_tb.sv
