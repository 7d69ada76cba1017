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
    input  logic       [HOSTS-1:0]                  i_host_awvalid,
    output logic       [HOSTS-1:0]                  o_host_awready,
    input  logic       [HOSTS-1:0][  HOST_ID_W-1:0] i_host_awid,
    input  logic       [HOSTS-1:0][       PA_W-1:0] i_host_awaddr,
    input  axi_len_t   [HOSTS-1:0]                  i_host_awlen,
    input  axi_size_t  [HOSTS-1:0]                  i_host_awsize,
    input  axi_burst_t [HOSTS-1:0]                  i_host_awburst,
    input  logic       [HOSTS-1:0]                  i_host_awlock,
    input  logic       [HOSTS-1:0][AXI_CACHE_W-1:0] i_host_awcache,
    input  logic       [HOSTS-1:0][ AXI_PROT_W-1:0] i_host_awprot,
    input  logic       [HOSTS-1:0][  AXI_QOS_W-1:0] i_host_awqos,
    input  logic       [HOSTS-1:0][HOST_USER_W-1:0] i_host_awuser,
    input  logic       [HOSTS-1:0]                  i_host_wvalid,
    output logic       [HOSTS-1:0]                  o_host_wready,
    input  logic       [HOSTS-1:0][HOST_DATA_W-1:0] i_host_wdata,
    input  logic       [HOSTS-1:0][HOST_STRB_W-1:0] i_host_wstrb,
    input  logic       [HOSTS-1:0]                  i_host_wlast,
    output logic       [HOSTS-1:0]                  o_host_bvalid,
    input  logic       [HOSTS-1:0]                  i_host_bready,
    output logic       [HOSTS-1:0][  HOST_ID_W-1:0] o_host_bid,
    output axi_resp_t  [HOSTS-1:0]                  o_host_bresp,
    input  logic       [HOSTS-1:0]                  i_host_arvalid,
    output logic       [HOSTS-1:0]                  o_host_arready,
    input  logic       [HOSTS-1:0][  HOST_ID_W-1:0] i_host_arid,
    input  logic       [HOSTS-1:0][       PA_W-1:0] i_host_araddr,
    input  axi_len_t   [HOSTS-1:0]                  i_host_arlen,
    input  axi_size_t  [HOSTS-1:0]                  i_host_arsize,
    input  axi_burst_t [HOSTS-1:0]                  i_host_arburst,
    input  logic       [HOSTS-1:0]                  i_host_arlock,
    input  logic       [HOSTS-1:0][AXI_CACHE_W-1:0] i_host_arcache,
    input  logic       [HOSTS-1:0][ AXI_PROT_W-1:0] i_host_arprot,
    input  logic       [HOSTS-1:0][  AXI_QOS_W-1:0] i_host_arqos,
    input  logic       [HOSTS-1:0][HOST_USER_W-1:0] i_host_aruser,
    output logic       [HOSTS-1:0]                  o_host_rvalid,
    input  logic       [HOSTS-1:0]                  i_host_rready,
    output logic       [HOSTS-1:0][  HOST_ID_W-1:0] o_host_rid,
    output logic       [HOSTS-1:0][HOST_DATA_W-1:0] o_host_rdata,
    output axi_resp_t  [HOSTS-1:0]                  o_host_rresp,
    output logic       [HOSTS-1:0]                  o_host_rlast,

    // Stash ports
    input  logic [STASH_PORTS-1:0]                   i_stash_tvalid,
    output logic [STASH_PORTS-1:0]                   o_stash_tready,
    input  logic [STASH_PORTS-1:0][STASH_DATA_W-1:0] i_stash_tdata,
    input  logic [STASH_PORTS-1:0][STASH_KEEP_W-1:0] i_stash_tkeep,
    input  logic [STASH_PORTS-1:0]                   i_stash_tlast,
    input  logic [STASH_PORTS-1:0][STASH_USER_W-1:0] i_stash_tuser,

    // Memory ports
    output logic       [MEM_PORTS-1:0]                 o_mem_awvalid,
    input  logic       [MEM_PORTS-1:0]                 i_mem_awready,
    output logic       [MEM_PORTS-1:0][  MEM_ID_W-1:0] o_mem_awid,
    output logic       [MEM_PORTS-1:0][      PA_W-1:0] o_mem_awaddr,
    output axi_len_t   [MEM_PORTS-1:0]                 o_mem_awlen,
    output axi_size_t  [MEM_PORTS-1:0]                 o_mem_awsize,
    output axi_burst_t [MEM_PORTS-1:0]                 o_mem_awburst,
    output logic       [MEM_PORTS-1:0]                 o_mem_wvalid,
    input  logic       [MEM_PORTS-1:0]                 i_mem_wready,
    output logic       [MEM_PORTS-1:0][MEM_DATA_W-1:0] o_mem_wdata,
    output logic       [MEM_PORTS-1:0][MEM_STRB_W-1:0] o_mem_wstrb,
    output logic       [MEM_PORTS-1:0]                 o_mem_wlast,
    input  logic       [MEM_PORTS-1:0]                 i_mem_bvalid,
    output logic       [MEM_PORTS-1:0]                 o_mem_bready,
    input  logic       [MEM_PORTS-1:0][  MEM_ID_W-1:0] i_mem_bid,
    input  axi_resp_t  [MEM_PORTS-1:0]                 i_mem_bresp,
    output logic       [MEM_PORTS-1:0]                 o_mem_arvalid,
    input  logic       [MEM_PORTS-1:0]                 i_mem_arready,
    output logic       [MEM_PORTS-1:0][  MEM_ID_W-1:0] o_mem_arid,
    output logic       [MEM_PORTS-1:0][      PA_W-1:0] o_mem_araddr,
    output axi_len_t   [MEM_PORTS-1:0]                 o_mem_arlen,
    output axi_size_t  [MEM_PORTS-1:0]                 o_mem_arsize,
    output axi_burst_t [MEM_PORTS-1:0]                 o_mem_arburst,
    input  logic       [MEM_PORTS-1:0]                 i_mem_rvalid,
    output logic       [MEM_PORTS-1:0]                 o_mem_rready,
    input  logic       [MEM_PORTS-1:0][  MEM_ID_W-1:0] i_mem_rid,
    input  logic       [MEM_PORTS-1:0][MEM_DATA_W-1:0] i_mem_rdata,
    input  axi_resp_t  [MEM_PORTS-1:0]                 i_mem_rresp,
    input  logic       [MEM_PORTS-1:0]                 i_mem_rlast,

    // Register port
    input  logic                    i_apb_psel,
    input  logic                    i_apb_penable,
    input  logic                    i_apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [  APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_apb_pstrb,
    input  logic [  APB_PROT_W-1:0] i_apb_pprot,
    output logic                    o_apb_pready,
    output logic [  APB_DATA_W-1:0] o_apb_prdata,
    output logic                    o_apb_pslverr,

    output logic o_irq
);

  localparam int unsigned NS = SLICES / MEM_PORTS;
  localparam int unsigned ERR_STASH = HOSTS + SLICES + MEM_PORTS;
  localparam int unsigned ERR_RING = ERR_STASH + 1;
  localparam int unsigned ERR_STASH1 = ERR_RING + 1;
  localparam int unsigned N_ERR = ERR_STASH1 + 1;

  // ==========================================================================
  // Shared state
  // ==========================================================================

  hly_win_table_t                            win_active;
  hly_shadow_t                               win_shadow;
  logic           [WINDOWS-1:0]              win_changed;
  logic                                      commit_pending;
  hly_bw_vec_t    [MEM_PORTS-1:0]            bw_vec;
  hly_bw_evt_t    [MEM_PORTS-1:0]            bw_evt;
  logic           [ SLICES-1:0][  PARTS-1:0] at_cap;
  logic           [  HOSTS-1:0][WINDOWS-1:0] host_win_busy;
  logic           [WINDOWS-1:0]              ring_win_busy;
  logic           [WINDOWS-1:0]              win_busy;
  hly_cfg_t                                  cfg;
  logic           [ SLICES-1:0]              slice_init_done;
  logic                                      init_done;

  logic           [  N_ERR-1:0]              err_valid;
  hly_err_t       [  N_ERR-1:0]              err;

  always_comb begin
    win_busy = ring_win_busy;
    for (int unsigned h = 0; h < HOSTS; h++) begin
      win_busy |= host_win_busy[h];
    end
  end

  assign init_done = &slice_init_done;

  // Port inputs that the cache ignores
  logic unused_inputs;
  assign unused_inputs = ^{i_host_awlock, i_host_awcache, i_host_awprot, i_host_awqos,
                           i_host_arlock, i_host_arcache, i_host_arprot, i_host_arqos,
                           i_apb_paddr[1:0], i_apb_pprot};

  // Maintenance signals
  hly_regs_pkg::hly_maint_cmd_t maint_cmd;
  logic maint_busy;
  logic maint_done;
  logic [APB_DATA_W-1:0] maint_kept;
  logic cc_valid;
  la_t cc_first;
  la_t cc_last;
  logic cc_ready;
  logic cc_done;
  logic walk_start;
  hly_walk_cmd_t walk_cmd;
  logic [SLICES-1:0] walk_done;
  logic [SLICES-1:0][WALK_KEPT_W-1:0] walk_kept;

  // ==========================================================================
  // Registers and events
  // ==========================================================================

  logic evt_snapshot;
  hly_regs_pkg::hly_ring_cfg_t [RINGS-1:0] ring_cfg;
  hly_regs_pkg::hly_ring_ptr_t [RINGS-1:0] ring_prod;
  logic [RINGS-1:0] ring_cons_set;
  hly_regs_pkg::hly_ring_ptr_t [RINGS-1:0] ring_cons;
  logic [RINGS-1:0][hly_regs_pkg::COUNT_W-1:0] ring_loss;
  logic [RINGS-1:0] ring_inflight;
  hly_regs_pkg::hly_rec_ring_t [STASH_PORTS-1:0] rec_cfg;
  hly_regs_pkg::hly_ring_ptr_t [STASH_PORTS-1:0] rec_prod;
  hly_regs_pkg::hly_chan_cfg_t [CHANNELS-1:0] chan_cfg;
  logic [CHANNELS-1:0][hly_regs_pkg::SEQ_W-1:0] ch_expect;
  logic [CHANNELS-1:0][hly_regs_pkg::CLASSES-1:0][hly_regs_pkg::COUNT_W-1:0] ch_class;
  hly_regs_pkg::hly_part_count_t [PARTS-1:0] part_count;
  hly_regs_pkg::hly_mem_count_t [PARTS-1:0][MEM_PORTS-1:0] mem_count;
  hly_slice_evt_t [SLICES-1:0] slice_evt;

  // Trigger capture
  hly_cap_cfg_t    [RINGS-1:0]                   cap_cfg;
  logic            [RINGS-1:0]                   cap_trigger;
  seg_mask_t       [RINGS-1:0]                   cap_free;
  hly_cap_status_t [RINGS-1:0]                   cap_status;
  logic            [RINGS-1:0]                   cap_lock;
  logic            [RINGS-1:0]                   cap_miss;
  logic            [RINGS-1:0][CAP_MISSED_W-1:0] cap_missed;

  hly_events #(
      .SLICES(SLICES)
  ) u_events (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_evt       (slice_evt),
      .i_bw_evt    (bw_evt),
      .i_snapshot  (evt_snapshot),
      .o_part_count(part_count),
      .o_mem_count (mem_count),
      .i_cap_miss  (cap_miss),
      .o_cap_missed(cap_missed)
  );

  hly_regs #(
      .SLICES(SLICES),
      .SETS  (SETS),
      .N_ERR (N_ERR)
  ) u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_apb_psel      (i_apb_psel),
      .i_apb_penable   (i_apb_penable),
      .i_apb_pwrite    (i_apb_pwrite),
      .i_apb_paddr     (i_apb_paddr[APB_ADDR_W-1:2]),
      .i_apb_pwdata    (i_apb_pwdata),
      .i_apb_pstrb     (i_apb_pstrb),
      .o_apb_pready    (o_apb_pready),
      .o_apb_prdata    (o_apb_prdata),
      .o_apb_pslverr   (o_apb_pslverr),
      .o_win_active    (win_active),
      .o_win_shadow    (win_shadow),
      .o_win_changed   (win_changed),
      .o_commit_pending(commit_pending),
      .i_win_busy      (win_busy),
      .o_cfg           (cfg),
      .i_err_valid     (err_valid),
      .i_err           (err),
      .i_init_done     (init_done),
      .o_ring          (ring_cfg),
      .i_ring_prod     (ring_prod),
      .i_ring_cons_set (ring_cons_set),
      .i_ring_cons     (ring_cons),
      .i_ring_loss     (ring_loss),
      .i_ring_inflight (ring_inflight),
      .o_rec           (rec_cfg),
      .i_rec_prod      (rec_prod),
      .o_cap           (cap_cfg),
      .o_cap_trigger   (cap_trigger),
      .o_cap_free      (cap_free),
      .i_cap_status    (cap_status),
      .i_cap_lock      (cap_lock),
      .o_cap_miss      (cap_miss),
      .i_cap_missed    (cap_missed),
      .o_chan          (chan_cfg),
      .i_ch_expect     (ch_expect),
      .i_ch_class      (ch_class),
      .o_maint         (maint_cmd),
      .i_maint_busy    (maint_busy),
      .i_maint_done    (maint_done),
      .i_maint_kept    (maint_kept),
      .o_cc_valid      (cc_valid),
      .o_cc_first      (cc_first),
      .o_cc_last       (cc_last),
      .i_cc_ready      (cc_ready),
      .i_cc_done       (cc_done),
      .o_evt_snapshot  (evt_snapshot),
      .i_part_count    (part_count),
      .i_mem_count     (mem_count),
      .o_irq           (o_irq)
  );

  hly_maint #(
      .SLICES(SLICES)
  ) u_maint (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cmd       (maint_cmd),
      .o_busy      (maint_busy),
      .o_done      (maint_done),
      .o_kept      (maint_kept),
      .i_cc_valid  (cc_valid),
      .i_cc_first  (cc_first),
      .i_cc_last   (cc_last),
      .o_cc_ready  (cc_ready),
      .o_cc_done   (cc_done),
      .o_walk_start(walk_start),
      .o_walk      (walk_cmd),
      .i_walk_done (walk_done),
      .i_walk_kept (walk_kept)
  );

  // ==========================================================================
  // Host ports
  // ==========================================================================

  logic         [    SOURCES-1:0] src_req_valid;
  hly_req_t     [    SOURCES-1:0] src_req;
  logic         [    SOURCES-1:0] src_req_ready;
  logic         [    SOURCES-1:0] src_rsp_valid;
  hly_rsp_t     [      HOSTS-1:0] src_rsp;
  hly_ack_t     [STASH_PORTS-1:0] stash_rsp;

  logic         [      HOSTS-1:0] unc_valid;
  hly_unc_req_t [      HOSTS-1:0] unc;
  logic         [      HOSTS-1:0] unc_ready;
  logic         [      HOSTS-1:0] unc_rsp_valid;
  hly_unc_rsp_t [      HOSTS-1:0] unc_rsp;

  for (genvar h = 0; h < HOSTS; h++) begin : g_host
    hly_host_port #(
        .HOST_ID(h),
        .SLICES (SLICES),
        .SETS   (SETS)
    ) u_host_port (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_enable        (init_done),
        .i_awvalid       (i_host_awvalid[h]),
        .o_awready       (o_host_awready[h]),
        .i_awid          (i_host_awid[h]),
        .i_awaddr        (i_host_awaddr[h]),
        .i_awlen         (i_host_awlen[h]),
        .i_awsize        (i_host_awsize[h]),
        .i_awburst       (i_host_awburst[h]),
        .i_awuser        (i_host_awuser[h]),
        .i_wvalid        (i_host_wvalid[h]),
        .o_wready        (o_host_wready[h]),
        .i_wdata         (i_host_wdata[h]),
        .i_wstrb         (i_host_wstrb[h]),
        .i_wlast         (i_host_wlast[h]),
        .o_bvalid        (o_host_bvalid[h]),
        .i_bready        (i_host_bready[h]),
        .o_bid           (o_host_bid[h]),
        .o_bresp         (o_host_bresp[h]),
        .i_arvalid       (i_host_arvalid[h]),
        .o_arready       (o_host_arready[h]),
        .i_arid          (i_host_arid[h]),
        .i_araddr        (i_host_araddr[h]),
        .i_arlen         (i_host_arlen[h]),
        .i_arsize        (i_host_arsize[h]),
        .i_arburst       (i_host_arburst[h]),
        .i_aruser        (i_host_aruser[h]),
        .o_rvalid        (o_host_rvalid[h]),
        .i_rready        (i_host_rready[h]),
        .o_rid           (o_host_rid[h]),
        .o_rdata         (o_host_rdata[h]),
        .o_rresp         (o_host_rresp[h]),
        .o_rlast         (o_host_rlast[h]),
        .i_win_active    (win_active),
        .i_win_shadow    (win_shadow),
        .i_win_changed   (win_changed),
        .i_commit_pending(commit_pending),
        .o_win_busy      (host_win_busy[h]),
        .i_ring_overwrite(cfg.ring_overwrite),
        .o_req_valid     (src_req_valid[h]),
        .o_req           (src_req[h]),
        .i_req_ready     (src_req_ready[h]),
        .i_rsp_valid     (src_rsp_valid[h]),
        .i_rsp           (src_rsp[h]),
        .i_at_cap        (at_cap),
        .i_rd_hold       (bw_vec[h/UNC_STREAMS].rd_hold),
        .o_unc_valid     (unc_valid[h]),
        .o_unc           (unc[h]),
        .i_unc_ready     (unc_ready[h]),
        .i_unc_rsp_valid (unc_rsp_valid[h]),
        .i_unc_rsp       (unc_rsp[h]),
        .o_err_valid     (err_valid[h]),
        .o_err           (err[h])
    );
  end

  // ==========================================================================
  // Stash ports
  // ==========================================================================

  logic           [STASH_PORTS-1:0] stash_enable;
  logic           [STASH_PORTS-1:0] space_valid;
  hly_space_req_t [STASH_PORTS-1:0] space;
  logic           [STASH_PORTS-1:0] space_ready;
  hly_space_gnt_t [STASH_PORTS-1:0] space_gnt;
  logic           [STASH_PORTS-1:0] retire_valid;
  hly_retire_t    [STASH_PORTS-1:0] retire;

  // Port p owns channels 8p to 8p + 7 of the registers
  for (genvar p = 0; p < STASH_PORTS; p++) begin : g_stash
    localparam int unsigned FIRST = p * PORT_CHANNELS;
    localparam int unsigned ERR_IDX = (p == 0) ? ERR_STASH : ERR_STASH1;

    // Each port waits for init and its own record ring
    assign stash_enable[p] = init_done && rec_cfg[p].en;

    hly_stash #(
        .PORT(p)
    ) u_stash (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_tvalid      (i_stash_tvalid[p]),
        .o_tready      (o_stash_tready[p]),
        .i_tdata       (i_stash_tdata[p]),
        .i_tkeep       (i_stash_tkeep[p]),
        .i_tlast       (i_stash_tlast[p]),
        .i_tuser       (i_stash_tuser[p]),
        .i_enable      (stash_enable[p]),
        .i_chan        (chan_cfg[FIRST+:PORT_CHANNELS]),
        .o_ch_expect   (ch_expect[FIRST+:PORT_CHANNELS]),
        .i_snapshot    (evt_snapshot),
        .o_ch_class    (ch_class[FIRST+:PORT_CHANNELS]),
        .o_space_valid (space_valid[p]),
        .o_space       (space[p]),
        .i_space_ready (space_ready[p]),
        .i_space_gnt   (space_gnt[p]),
        .o_retire_valid(retire_valid[p]),
        .o_retire      (retire[p]),
        .o_req_valid   (src_req_valid[SRC_STASH+p]),
        .o_req         (src_req[SRC_STASH+p]),
        .i_req_ready   (src_req_ready[SRC_STASH+p]),
        .i_rsp_valid   (src_rsp_valid[SRC_STASH+p]),
        .i_rsp         (stash_rsp[p]),
        .o_err_valid   (err_valid[ERR_IDX]),
        .o_err         (err[ERR_IDX])
    );
  end

  // ==========================================================================
  // Ring manager
  // ==========================================================================

  hly_ring_mgr u_ring_mgr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ring          (ring_cfg),
      .o_ring_prod     (ring_prod),
      .o_ring_cons_set (ring_cons_set),
      .o_ring_cons     (ring_cons),
      .o_ring_inflight (ring_inflight),
      .i_snapshot      (evt_snapshot),
      .o_ring_loss     (ring_loss),
      .i_rec           (rec_cfg),
      .o_rec_prod      (rec_prod),
      .i_win_active    (win_active),
      .i_win_shadow    (win_shadow),
      .i_win_changed   (win_changed),
      .i_commit_pending(commit_pending),
      .o_win_busy      (ring_win_busy),
      .i_space_valid   (space_valid),
      .i_space         (space),
      .o_space_ready   (space_ready),
      .o_space_gnt     (space_gnt),
      .i_retire_valid  (retire_valid),
      .i_retire        (retire),
      .i_cap           (cap_cfg),
      .i_cap_trigger   (cap_trigger),
      .i_cap_free      (cap_free),
      .o_cap_status    (cap_status),
      .o_cap_lock      (cap_lock),
      .o_err_valid     (err_valid[ERR_RING]),
      .o_err           (err[ERR_RING])
  );

  // ==========================================================================
  // Crossbar
  // ==========================================================================

  logic     [SLICES-1:0] slc_host_valid;
  hly_req_t [SLICES-1:0] slc_host_req;
  logic     [SLICES-1:0] slc_host_ready;
  logic     [SLICES-1:0] slc_stash_valid;
  hly_req_t [SLICES-1:0] slc_stash_req;
  logic     [SLICES-1:0] slc_stash_ready;
  logic     [SLICES-1:0] slc_rsp_valid;
  hly_rsp_t [SLICES-1:0] slc_rsp;
  logic     [SLICES-1:0] slc_rsp_ready;

  hly_xbar #(
      .SLICES(SLICES),
      .SETS  (SETS)
  ) u_xbar (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_age_limit    (cfg.age_limit),
      .i_req_valid    (src_req_valid),
      .i_req          (src_req),
      .o_req_ready    (src_req_ready),
      .o_host_valid   (slc_host_valid),
      .o_host_req     (slc_host_req),
      .i_host_ready   (slc_host_ready),
      .o_stash_valid  (slc_stash_valid),
      .o_stash_req    (slc_stash_req),
      .i_stash_ready  (slc_stash_ready),
      .i_slc_rsp_valid(slc_rsp_valid),
      .i_slc_rsp      (slc_rsp),
      .o_slc_rsp_ready(slc_rsp_ready),
      .o_rsp_valid    (src_rsp_valid),
      .o_rsp          (src_rsp),
      .o_stash_rsp    (stash_rsp)
  );

  // ==========================================================================
  // Slices
  // ==========================================================================

  logic        [SLICES-1:0] mem_rd_valid;
  hly_mem_rd_t [SLICES-1:0] mem_rd;
  logic        [SLICES-1:0] mem_rd_ready;
  logic        [SLICES-1:0] fill_valid;
  hly_fill_t   [SLICES-1:0] fill;
  logic        [SLICES-1:0] mem_wr_valid;
  hly_mem_wr_t [SLICES-1:0] mem_wr;
  logic        [SLICES-1:0] mem_wr_ready;
  logic        [SLICES-1:0] wr_ack_valid;
  hly_wr_ack_t [SLICES-1:0] wr_ack;

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    hly_slice #(
        .SLICE_ID(s),
        .SLICES  (SLICES),
        .SETS    (SETS)
    ) u_slice (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_cfg         (slice_cfg(cfg)),
        .i_host_valid  (slc_host_valid[s]),
        .i_host_req    (slc_host_req[s]),
        .o_host_ready  (slc_host_ready[s]),
        .i_stash_valid (slc_stash_valid[s]),
        .i_stash_req   (slc_stash_req[s]),
        .o_stash_ready (slc_stash_ready[s]),
        .o_rsp_valid   (slc_rsp_valid[s]),
        .o_rsp         (slc_rsp[s]),
        .i_rsp_ready   (slc_rsp_ready[s]),
        .o_mem_rd_valid(mem_rd_valid[s]),
        .o_mem_rd      (mem_rd[s]),
        .i_mem_rd_ready(mem_rd_ready[s]),
        .i_fill_valid  (fill_valid[s]),
        .i_fill        (fill[s]),
        .o_mem_wr_valid(mem_wr_valid[s]),
        .o_mem_wr      (mem_wr[s]),
        .i_mem_wr_ready(mem_wr_ready[s]),
        .i_wr_ack_valid(wr_ack_valid[s]),
        .i_wr_ack      (wr_ack[s]),
        .o_init_done   (slice_init_done[s]),
        .i_walk_start  (walk_start),
        .i_walk        (walk_cmd),
        .o_walk_done   (walk_done[s]),
        .o_walk_kept   (walk_kept[s]),
        .o_err_valid   (err_valid[HOSTS+s]),
        .o_err         (err[HOSTS+s]),
        .o_evt         (slice_evt[s]),
        .i_bw_vec      (bw_vec[s/NS]),
        .o_at_cap      (at_cap[s])
    );
  end

  // ==========================================================================
  // Memory ports
  // ==========================================================================

  for (genvar p = 0; p < MEM_PORTS; p++) begin : g_mem
    localparam int unsigned FIRST = p * NS;

    logic [NS-1:0] port_rd_ready;
    logic [NS-1:0] port_fill_valid;
    hly_fill_t [NS-1:0] port_fill;
    logic [NS-1:0] port_wr_ready;
    logic [NS-1:0] port_wr_ack_valid;
    hly_wr_ack_t [NS-1:0] port_wr_ack;

    hly_mem_port #(
        .PORT_ID(p),
        .NS     (NS)
    ) u_mem_port (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_cfg          (mem_cfg(cfg)),
        .i_commit_pending(commit_pending),
        .i_rd_valid     (mem_rd_valid[FIRST+:NS]),
        .i_rd           (mem_rd[FIRST+:NS]),
        .o_rd_ready     (port_rd_ready),
        .o_fill_valid   (port_fill_valid),
        .o_fill         (port_fill),
        .i_wr_valid     (mem_wr_valid[FIRST+:NS]),
        .i_wr           (mem_wr[FIRST+:NS]),
        .o_wr_ready     (port_wr_ready),
        .o_wr_ack_valid (port_wr_ack_valid),
        .o_wr_ack       (port_wr_ack),
        .i_unc_valid    (unc_valid[2*p+:UNC_STREAMS]),
        .i_unc          (unc[2*p+:UNC_STREAMS]),
        .o_unc_ready    (unc_ready[2*p+:UNC_STREAMS]),
        .o_unc_rsp_valid(unc_rsp_valid[2*p+:UNC_STREAMS]),
        .o_unc_rsp      (unc_rsp[2*p+:UNC_STREAMS]),
        .o_bw_vec       (bw_vec[p]),
        .o_bw_evt       (bw_evt[p]),
        .o_awvalid      (o_mem_awvalid[p]),
        .i_awready      (i_mem_awready[p]),
        .o_awid         (o_mem_awid[p]),
        .o_awaddr       (o_mem_awaddr[p]),
        .o_awlen        (o_mem_awlen[p]),
        .o_awsize       (o_mem_awsize[p]),
        .o_awburst      (o_mem_awburst[p]),
        .o_wvalid       (o_mem_wvalid[p]),
        .i_wready       (i_mem_wready[p]),
        .o_wdata        (o_mem_wdata[p]),
        .o_wstrb        (o_mem_wstrb[p]),
        .o_wlast        (o_mem_wlast[p]),
        .i_bvalid       (i_mem_bvalid[p]),
        .o_bready       (o_mem_bready[p]),
        .i_bid          (i_mem_bid[p]),
        .i_bresp        (i_mem_bresp[p]),
        .o_arvalid      (o_mem_arvalid[p]),
        .i_arready      (i_mem_arready[p]),
        .o_arid         (o_mem_arid[p]),
        .o_araddr       (o_mem_araddr[p]),
        .o_arlen        (o_mem_arlen[p]),
        .o_arsize       (o_mem_arsize[p]),
        .o_arburst      (o_mem_arburst[p]),
        .i_rvalid       (i_mem_rvalid[p]),
        .o_rready       (o_mem_rready[p]),
        .i_rid          (i_mem_rid[p]),
        .i_rdata        (i_mem_rdata[p]),
        .i_rresp        (i_mem_rresp[p]),
        .i_rlast        (i_mem_rlast[p]),
        .o_err_valid    (err_valid[HOSTS+SLICES+p]),
        .o_err          (err[HOSTS+SLICES+p])
    );

    assign mem_rd_ready[FIRST+:NS] = port_rd_ready;
    assign fill_valid[FIRST+:NS]   = port_fill_valid;
    assign fill[FIRST+:NS]         = port_fill;
    assign mem_wr_ready[FIRST+:NS] = port_wr_ready;
    assign wr_ack_valid[FIRST+:NS] = port_wr_ack_valid;
    assign wr_ack[FIRST+:NS]       = port_wr_ack;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Host port handshakes
  for (genvar h = 0; h < HOSTS; h++) begin : g_host_check
    a_host_aw_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_host_awvalid[h] && !o_host_awready[h] ##1 $past(i_rst_n) |-> i_host_awvalid[h] && $stable(
        {i_host_awid[h], i_host_awaddr[h], i_host_awlen[h], i_host_awsize[h], i_host_awburst[h]}
    ));

    a_host_w_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_host_wvalid[h] && !o_host_wready[h] ##1 $past(i_rst_n) |-> i_host_wvalid[h] && $stable(
        {i_host_wdata[h], i_host_wstrb[h], i_host_wlast[h]}
    ));

    a_host_ar_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_host_arvalid[h] && !o_host_arready[h] ##1 $past(i_rst_n) |-> i_host_arvalid[h] && $stable(
        {i_host_arid[h], i_host_araddr[h], i_host_arlen[h], i_host_arsize[h], i_host_arburst[h]}
    ));

    a_host_b_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_host_bvalid[h] && !i_host_bready[h] ##1 $past(i_rst_n) |-> o_host_bvalid[h] && $stable(
        {o_host_bid[h], o_host_bresp[h]}
    ));

    a_host_r_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_host_rvalid[h] && !i_host_rready[h] ##1 $past(i_rst_n) |-> o_host_rvalid[h] && $stable(
        {o_host_rid[h], o_host_rdata[h], o_host_rresp[h], o_host_rlast[h]}
    ));
  end

  // Stash ports
  for (genvar p = 0; p < STASH_PORTS; p++) begin : g_stash_check
    a_stash_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_stash_tvalid[p] && !o_stash_tready[p] ##1 $past(i_rst_n) |-> i_stash_tvalid[p] && $stable(
        {i_stash_tdata[p], i_stash_tkeep[p], i_stash_tlast[p], i_stash_tuser[p]}
    ));
  end

  // Memory ports
  for (genvar p = 0; p < MEM_PORTS; p++) begin : g_mem_check
    a_mem_aw_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_mem_awvalid[p] && !i_mem_awready[p] ##1 $past(i_rst_n) |-> o_mem_awvalid[p] && $stable(
        {o_mem_awid[p], o_mem_awaddr[p], o_mem_awlen[p], o_mem_awsize[p], o_mem_awburst[p]}
    ));

    a_mem_w_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_mem_wvalid[p] && !i_mem_wready[p] ##1 $past(i_rst_n) |-> o_mem_wvalid[p] && $stable(
        {o_mem_wdata[p], o_mem_wstrb[p], o_mem_wlast[p]}
    ));

    a_mem_ar_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_mem_arvalid[p] && !i_mem_arready[p] ##1 $past(i_rst_n) |-> o_mem_arvalid[p] && $stable(
        {o_mem_arid[p], o_mem_araddr[p], o_mem_arlen[p], o_mem_arsize[p], o_mem_arburst[p]}
    ));

    a_mem_b_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_mem_bvalid[p] && !o_mem_bready[p] ##1 $past(i_rst_n) |-> i_mem_bvalid[p] && $stable(
        {i_mem_bid[p], i_mem_bresp[p]}
    ));

    a_mem_r_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_mem_rvalid[p] && !o_mem_rready[p] ##1 $past(i_rst_n) |-> i_mem_rvalid[p] && $stable(
        {i_mem_rid[p], i_mem_rdata[p], i_mem_rresp[p], i_mem_rlast[p]}
    ));
  end

  // APB protocol, one wait state per transfer
  a_apb_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && i_apb_psel && i_apb_penable
      |-> $past(i_apb_psel && (!i_apb_penable || !o_apb_pready)));

  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && i_apb_psel && i_apb_penable
      |-> $stable({i_apb_paddr, i_apb_pwrite, i_apb_pwdata, i_apb_pstrb}));

  a_apb_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && i_apb_psel && i_apb_penable |-> o_apb_pready == $past(i_apb_penable));

  // Quiet while slices initialize
  a_quiet_until_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !init_done |-> (o_host_awready == '0) && (o_host_arready == '0) && (o_host_wready == '0)
      && (o_stash_tready == '0) && (o_mem_awvalid == '0) && (o_mem_arvalid == '0)
      && (o_mem_wvalid == '0));
`endif

endmodule
