// ============================================================================
// hly_llc.sv : Henley-LLC top level
// ============================================================================

module hly_llc
  import hly_pkg::*;
#(
    parameter int unsigned SLICES = FULL_SLICES,
    parameter int unsigned SETS   = FULL_SETS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Host ports
    input  logic [HOSTS-1:0]                  i_host_awvalid,
    output logic [HOSTS-1:0]                  o_host_awready,
    input  logic [HOSTS-1:0][  HOST_ID_W-1:0] i_host_awid,
    input  logic [HOSTS-1:0][       PA_W-1:0] i_host_awaddr,
    input  logic [HOSTS-1:0][            7:0] i_host_awlen,
    input  logic [HOSTS-1:0][            2:0] i_host_awsize,
    input  logic [HOSTS-1:0][            1:0] i_host_awburst,
    input  logic [HOSTS-1:0]                  i_host_awlock,
    input  logic [HOSTS-1:0][            3:0] i_host_awcache,
    input  logic [HOSTS-1:0][            2:0] i_host_awprot,
    input  logic [HOSTS-1:0][            3:0] i_host_awqos,
    input  logic [HOSTS-1:0][HOST_USER_W-1:0] i_host_awuser,
    input  logic [HOSTS-1:0]                  i_host_wvalid,
    output logic [HOSTS-1:0]                  o_host_wready,
    input  logic [HOSTS-1:0][HOST_DATA_W-1:0] i_host_wdata,
    input  logic [HOSTS-1:0][HOST_STRB_W-1:0] i_host_wstrb,
    input  logic [HOSTS-1:0]                  i_host_wlast,
    output logic [HOSTS-1:0]                  o_host_bvalid,
    input  logic [HOSTS-1:0]                  i_host_bready,
    output logic [HOSTS-1:0][  HOST_ID_W-1:0] o_host_bid,
    output logic [HOSTS-1:0][            1:0] o_host_bresp,
    input  logic [HOSTS-1:0]                  i_host_arvalid,
    output logic [HOSTS-1:0]                  o_host_arready,
    input  logic [HOSTS-1:0][  HOST_ID_W-1:0] i_host_arid,
    input  logic [HOSTS-1:0][       PA_W-1:0] i_host_araddr,
    input  logic [HOSTS-1:0][            7:0] i_host_arlen,
    input  logic [HOSTS-1:0][            2:0] i_host_arsize,
    input  logic [HOSTS-1:0][            1:0] i_host_arburst,
    input  logic [HOSTS-1:0]                  i_host_arlock,
    input  logic [HOSTS-1:0][            3:0] i_host_arcache,
    input  logic [HOSTS-1:0][            2:0] i_host_arprot,
    input  logic [HOSTS-1:0][            3:0] i_host_arqos,
    input  logic [HOSTS-1:0][HOST_USER_W-1:0] i_host_aruser,
    output logic [HOSTS-1:0]                  o_host_rvalid,
    input  logic [HOSTS-1:0]                  i_host_rready,
    output logic [HOSTS-1:0][  HOST_ID_W-1:0] o_host_rid,
    output logic [HOSTS-1:0][HOST_DATA_W-1:0] o_host_rdata,
    output logic [HOSTS-1:0][            1:0] o_host_rresp,
    output logic [HOSTS-1:0]                  o_host_rlast,

    // Stash port
    input  logic                    i_stash_tvalid,
    output logic                    o_stash_tready,
    input  logic [STASH_DATA_W-1:0] i_stash_tdata,
    input  logic [STASH_KEEP_W-1:0] i_stash_tkeep,
    input  logic                    i_stash_tlast,
    input  logic [STASH_USER_W-1:0] i_stash_tuser,

    // Memory ports
    output logic [MEM_PORTS-1:0]                 o_mem_awvalid,
    input  logic [MEM_PORTS-1:0]                 i_mem_awready,
    output logic [MEM_PORTS-1:0][  MEM_ID_W-1:0] o_mem_awid,
    output logic [MEM_PORTS-1:0][      PA_W-1:0] o_mem_awaddr,
    output logic [MEM_PORTS-1:0][           7:0] o_mem_awlen,
    output logic [MEM_PORTS-1:0][           2:0] o_mem_awsize,
    output logic [MEM_PORTS-1:0][           1:0] o_mem_awburst,
    output logic [MEM_PORTS-1:0]                 o_mem_wvalid,
    input  logic [MEM_PORTS-1:0]                 i_mem_wready,
    output logic [MEM_PORTS-1:0][MEM_DATA_W-1:0] o_mem_wdata,
    output logic [MEM_PORTS-1:0][MEM_STRB_W-1:0] o_mem_wstrb,
    output logic [MEM_PORTS-1:0]                 o_mem_wlast,
    input  logic [MEM_PORTS-1:0]                 i_mem_bvalid,
    output logic [MEM_PORTS-1:0]                 o_mem_bready,
    input  logic [MEM_PORTS-1:0][  MEM_ID_W-1:0] i_mem_bid,
    input  logic [MEM_PORTS-1:0][           1:0] i_mem_bresp,
    output logic [MEM_PORTS-1:0]                 o_mem_arvalid,
    input  logic [MEM_PORTS-1:0]                 i_mem_arready,
    output logic [MEM_PORTS-1:0][  MEM_ID_W-1:0] o_mem_arid,
    output logic [MEM_PORTS-1:0][      PA_W-1:0] o_mem_araddr,
    output logic [MEM_PORTS-1:0][           7:0] o_mem_arlen,
    output logic [MEM_PORTS-1:0][           2:0] o_mem_arsize,
    output logic [MEM_PORTS-1:0][           1:0] o_mem_arburst,
    input  logic [MEM_PORTS-1:0]                 i_mem_rvalid,
    output logic [MEM_PORTS-1:0]                 o_mem_rready,
    input  logic [MEM_PORTS-1:0][  MEM_ID_W-1:0] i_mem_rid,
    input  logic [MEM_PORTS-1:0][MEM_DATA_W-1:0] i_mem_rdata,
    input  logic [MEM_PORTS-1:0][           1:0] i_mem_rresp,
    input  logic [MEM_PORTS-1:0]                 i_mem_rlast,

    // Registers
    input  logic                    i_apb_psel,
    input  logic                    i_apb_penable,
    input  logic                    i_apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [  APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_apb_pstrb,
    input  logic [             2:0] i_apb_pprot,
    output logic                    o_apb_pready,
    output logic [  APB_DATA_W-1:0] o_apb_prdata,
    output logic                    o_apb_pslverr,

    output logic o_irq
);

endmodule
