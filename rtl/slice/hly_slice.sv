// ============================================================================
// hly_slice.sv : one cache slice
// ============================================================================

module hly_slice
  import hly_pkg::*;
  import hly_slice_pkg::*;
  import hly_slice_pipe_pkg::*;
#(
    parameter int unsigned SLICE_ID         = 0,
    parameter int unsigned SLICES           = 8,
    parameter int unsigned SETS             = 512,
    parameter int unsigned HOLD_LIMIT       = HOLD_CAP,
    parameter int unsigned STASH_WAIT_LIMIT = STASH_WAIT
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  hly_slice_cfg_t                   i_cfg,
    input  logic                             i_host_valid,
    input  hly_req_t                         i_host_req,
    output logic                             o_host_ready,
    input  logic                             i_stash_valid,
    input  hly_req_t                         i_stash_req,
    output logic                             o_stash_ready,
    output logic                             o_rsp_valid,
    output hly_rsp_t                         o_rsp,
    input  logic                             i_rsp_ready,
    output logic                             o_mem_rd_valid,
    output hly_mem_rd_t                      o_mem_rd,
    input  logic                             i_mem_rd_ready,
    input  logic                             i_fill_valid,
    input  hly_fill_t                        i_fill,
    output logic                             o_mem_wr_valid,
    output hly_mem_wr_t                      o_mem_wr,
    input  logic                             i_mem_wr_ready,
    input  logic                             i_wr_ack_valid,
    input  hly_wr_ack_t                      i_wr_ack,
    input  hly_bw_vec_t                      i_bw_vec,
    output logic           [      PARTS-1:0] o_at_cap,
    output logic                             o_init_done,
    input  logic                             i_walk_start,
    input  hly_walk_cmd_t                    i_walk,
    output logic                             o_walk_done,
    output logic           [WALK_KEPT_W-1:0] o_walk_kept,
    output logic                             o_err_valid,
    output hly_err_t                         o_err,
    output hly_slice_evt_t                   o_evt
);

  localparam int unsigned SB = $clog2(SLICES);
  localparam int unsigned XB = $clog2(SETS);
  localparam int unsigned ENTRY_W = LA_W - SB - XB + PART_W;

  typedef logic [WAYS-1:0][ENTRY_W-1:0] tag_row_t;

  // ==========================================================================
  // Issue windows
  // ==========================================================================

  logic        host_push_ready;
  window_vec_t host_valid;
  window_cmd_t host_cmd           [WINDOW_ENTRIES];
  window_vec_t host_aged;
  window_vec_t host_waited_unused;
  window_vec_t host_same_set;
  window_vec_t host_pick;
  payload_t    host_payload;
  window_vec_t host_take;
  logic        stash_push_ready;
  window_vec_t stash_valid;
  window_cmd_t stash_cmd          [WINDOW_ENTRIES];
  window_vec_t stash_aged;
  window_vec_t stash_waited;
  window_vec_t stash_same_set;
  window_vec_t stash_pick;
  payload_t    stash_payload;
  window_vec_t stash_take;

  hly_slice_window #(
      .SLICES(SLICES),
      .SETS  (SETS)
  ) u_host_win (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_age_limit (i_cfg.age_limit),
      .i_push_valid(i_host_valid && o_init_done),
      .i_push_req  (i_host_req),
      .o_push_ready(host_push_ready),
      .o_valid     (host_valid),
      .o_cmd       (host_cmd),
      .o_aged      (host_aged),
      .o_waited    (host_waited_unused),
      .o_same_set  (host_same_set),
      .i_pick      (host_pick),
      .o_payload   (host_payload),
      .i_take      (host_take)
  );

  hly_slice_window #(
      .SLICES    (SLICES),
      .SETS      (SETS),
      .WAIT_LIMIT(STASH_WAIT_LIMIT)
  ) u_stash_win (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_age_limit (i_cfg.age_limit),
      .i_push_valid(i_stash_valid && o_init_done),
      .i_push_req  (i_stash_req),
      .o_push_ready(stash_push_ready),
      .o_valid     (stash_valid),
      .o_cmd       (stash_cmd),
      .o_aged      (stash_aged),
      .o_waited    (stash_waited),
      .o_same_set  (stash_same_set),
      .i_pick      (stash_pick),
      .o_payload   (stash_payload),
      .i_take      (stash_take)
  );

  assign o_host_ready  = host_push_ready && o_init_done;
  assign o_stash_ready = stash_push_ready && o_init_done;

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  op_t                                      issue_op;
  payload_t                                 issue_payload;
  payload_t                                 pend_payload;
  mshr_vec_t                                mshr_busy;
  mshr_vec_t                                mshr_blocked;

  logic                                     tag_en;
  logic                                     tag_we;
  logic           [                 XB-1:0] tag_set;
  tag_row_t                                 tag_wdata;
  tag_row_t                                 tag_rdata;
  logic           [               WAYS-1:0] tag_single;
  logic           [               WAYS-1:0] tag_double;

  logic                                     st_re;
  logic           [                 XB-1:0] st_rset;
  logic                                     st_we;
  logic           [                 XB-1:0] st_wset;
  hly_set_state_t                           st_wdata;
  hly_set_state_t                           st_rdata;
  logic                                     st_single;
  logic                                     st_double;

  logic                                     data_en;
  logic                                     data_we;
  logic           [           XB+WAY_W-1:0] data_addr;
  line_t                                    data_wdata;
  line_t                                    data_rdata;
  logic           [         DATA_WORDS-1:0] data_single;
  logic           [         DATA_WORDS-1:0] data_double;

  mshr_vec_t                                mshr_valid;
  la_t                                      mshr_la         [      MSHRS];
  mshr_vec_t                                mshr_locked;
  way_t                                     mshr_lock_way   [      MSHRS];
  mshr_vec_t                                mshr_serve_fill;
  mshr_vec_t                                mshr_fill_err;
  mshr_vec_t                                mshr_install;
  mshr_vec_t                                mshr_prim_valid;
  req_hdr_t                                 mshr_prim       [      MSHRS];
  mshr_id_t                                 free_gen_id;
  mshr_id_t                                 free_host_id;
  logic           [               MSHR_W:0] free_gen_count;
  logic           [               MSHR_W:0] free_host_count;
  mshr_cmd_t                                mshr_cmd;
  logic                                     fill_cand;
  mshr_id_t                                 fill_id;
  logic                                     fill_take;
  logic                                     replay_cand;
  mshr_id_t                                 replay_id;
  pend_id_t                                 replay_pend;
  logic                                     replay_take;
  req_hdr_t                                 replay_hdr;
  logic                                     fb_rd;
  mshr_id_t                                 fb_rd_id;
  line_t                                    fb_data;

  logic                                     park;
  req_hdr_t                                 park_hdr;
  logic                                     pend_wr;
  pend_id_t                                 pend_wr_id;
  payload_t                                 pend_wr_payload;
  pend_id_t                                 park_id;
  pend_vec_t                                pend_free;
  pend_vec_t                                pend_free_all;
  logic                                     pend_rd;
  pend_id_t                                 pend_rd_id;
  mshr_vec_t                                mshr_ovl;
  pend_id_t                                 mshr_ovl_id     [      MSHRS];
  logic                                     ovl_free;
  pend_id_t                                 ovl_free_id;
  mask_t                                    wbb_mask        [WBB_ENTRIES];
  logic           [               PEND_W:0] pend_free_count;

  wbb_vec_t                                 wbb_valid;
  wbb_vec_t                                 wbb_flight;
  wbb_vec_t                                 wbb_full;
  la_t                                      wbb_la          [WBB_ENTRIES];
  logic           [                WBB_W:0] wbb_free_count;
  wbb_put_t                                 wbb_put;
  line_t                                    wbb_put_data;
  wbb_vec_t                                 wbb_pin_send;
  wbb_vec_t                                 wbb_pin_reuse;
  logic                                     wbb_rd;
  wbb_id_t                                  wbb_rd_id;
  line_t                                    wbb_rd_data;

  logic                                     fix_push;
  fix_t                                     fix_in;
  tag_row_t                                 fix_tag_row_in;
  line_t                                    fix_data_in;
  logic                                     fix_valid;
  fix_t                                     fix_head;
  tag_row_t                                 fix_head_row;
  line_t                                    fix_head_data;
  logic                                     fix_take;
  logic                                     fix_done;
  logic           [          FIX_DEPTH-1:0] hold_valid;
  la_t                                      hold_la         [  FIX_DEPTH];
  logic           [              FIX_W-1:0] fix_free_count;
  logic                                     scrub_valid;
  logic                                     scrub_aged;
  logic           [                 XB-1:0] scrub_set;
  way_t                                     scrub_way;
  logic                                     scrub_take;
  hly_walk_cmd_t                            walk_cmd;
  logic                                     walk_valid;
  logic                                     walk_aged;
  logic           [                 XB-1:0] walk_set;
  walk_slot_t                               walk_slot;
  logic                                     walk_take;
  logic           [         WALK_SLOTS-1:0] walk_first;
  way_mask_t                                walk_mask       [ WALK_SLOTS];
  walk_res_t                                walk_res;

  logic                                     rsp_push;
  hly_rsp_t                                 rsp_in;
  logic           [$clog2(RSP_DEPTH+1)-1:0] rsp_count;

  way_mask_t                                part_mask       [      PARTS];

  always_comb begin
    for (int unsigned part = 0; part < PARTS; part++) begin
      part_mask[part] = i_cfg.part_mask[part];
    end
  end

  // ==========================================================================
  // Issue
  // ==========================================================================

  hly_slice_issue #(
      .SLICES(SLICES),
      .SETS  (SETS)
  ) u_issue (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_enable         (o_init_done),
      .i_age_limit      (i_cfg.age_limit),
      .i_host_valid     (host_valid),
      .i_host_cmd       (host_cmd),
      .i_host_aged      (host_aged),
      .i_host_same_set  (host_same_set),
      .o_host_pick      (host_pick),
      .i_host_payload   (host_payload),
      .o_host_take      (host_take),
      .i_stash_valid    (stash_valid),
      .i_stash_cmd      (stash_cmd),
      .i_stash_aged     (stash_aged),
      .i_stash_waited   (stash_waited),
      .i_stash_same_set (stash_same_set),
      .o_stash_pick     (stash_pick),
      .i_stash_payload  (stash_payload),
      .o_stash_take     (stash_take),
      .i_fix_valid      (fix_valid),
      .i_fix_la         (fix_head.la),
      .i_fix_way        (fix_head.way),
      .i_fix_tag        (fix_head.tag_fix),
      .i_fix_data       (fix_head.data_fix),
      .o_fix_take       (fix_take),
      .i_hold_valid     (hold_valid),
      .i_hold_la        (hold_la),
      .i_free_fix       (fix_free_count),
      .i_fill_cand      (fill_cand),
      .i_fill_id        (fill_id),
      .o_fill_take      (fill_take),
      .i_replay_cand    (replay_cand),
      .i_replay_id      (replay_id),
      .i_replay_pend    (replay_pend),
      .i_replay_hdr     (replay_hdr),
      .o_replay_take    (replay_take),
      .i_scrub_valid    (scrub_valid),
      .i_scrub_aged     (scrub_aged),
      .i_scrub_set      (scrub_set),
      .i_scrub_way      (scrub_way),
      .o_scrub_take     (scrub_take),
      .i_walk_valid     (walk_valid),
      .i_walk_aged      (walk_aged),
      .i_walk_set       (walk_set),
      .i_walk_slot      (walk_slot),
      .i_walk_wb        (walk_cmd.op != WALK_INVAL),
      .o_walk_take      (walk_take),
      .i_mshr_la        (mshr_la),
      .i_mshr_install   (mshr_install),
      .i_mshr_prim_valid(mshr_prim_valid),
      .i_mshr_prim      (mshr_prim),
      .i_mshr_ovl       (mshr_ovl),
      .i_mshr_ovl_id    (mshr_ovl_id),
      .o_pend_rd        (pend_rd),
      .o_pend_rd_id     (pend_rd_id),
      .i_free_gen       (free_gen_count),
      .i_free_host      (free_host_count),
      .i_free_pend      (pend_free_count),
      .i_free_wbb       (wbb_free_count),
      .i_rsp_count      (rsp_count),
      .o_op             (issue_op),
      .o_payload        (issue_payload),
      .o_mshr_busy      (mshr_busy),
      .o_mshr_blocked   (mshr_blocked)
  );

  // ==========================================================================
  // Pipeline
  // ==========================================================================

  hly_slice_pipe #(
      .SLICE_ID(SLICE_ID),
      .SLICES  (SLICES),
      .SETS    (SETS)
  ) u_pipe (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_part_mask      (part_mask),
      .i_op             (issue_op),
      .i_payload        (issue_payload),
      .i_pend_payload   (pend_payload),
      .o_tag_en         (tag_en),
      .o_tag_we         (tag_we),
      .o_tag_set        (tag_set),
      .o_tag_wdata      (tag_wdata),
      .i_tag_rdata      (tag_rdata),
      .i_tag_single     (tag_single),
      .i_tag_double     (tag_double),
      .o_st_re          (st_re),
      .o_st_rset        (st_rset),
      .o_st_we          (st_we),
      .o_st_wset        (st_wset),
      .o_st_wdata       (st_wdata),
      .i_st_rdata       (st_rdata),
      .i_st_single      (st_single),
      .i_st_double      (st_double),
      .o_data_en        (data_en),
      .o_data_we        (data_we),
      .o_data_addr      (data_addr),
      .o_data_wdata     (data_wdata),
      .i_data_rdata     (data_rdata),
      .i_data_single    (data_single),
      .i_data_double    (data_double),
      .i_mshr_valid     (mshr_valid),
      .i_mshr_la        (mshr_la),
      .i_mshr_locked    (mshr_locked),
      .i_mshr_lock_way  (mshr_lock_way),
      .i_mshr_serve_fill(mshr_serve_fill),
      .i_mshr_fill_err  (mshr_fill_err),
      .i_mshr_install   (mshr_install),
      .i_mshr_prim_valid(mshr_prim_valid),
      .i_free_gen_id    (free_gen_id),
      .i_free_host_id   (free_host_id),
      .o_mshr_cmd       (mshr_cmd),
      .o_fb_rd          (fb_rd),
      .o_fb_rd_id       (fb_rd_id),
      .i_fb_data        (fb_data),
      .o_park           (park),
      .o_park_hdr       (park_hdr),
      .o_pend_wr        (pend_wr),
      .o_pend_wr_id     (pend_wr_id),
      .o_pend_wr_payload(pend_wr_payload),
      .i_park_id        (park_id),
      .o_pend_free      (pend_free),
      .i_wbb_valid      (wbb_valid),
      .i_wbb_flight     (wbb_flight),
      .i_wbb_full       (wbb_full),
      .i_wbb_la         (wbb_la),
      .o_wbb_put        (wbb_put),
      .o_wbb_put_data   (wbb_put_data),
      .o_wbb_pin_send   (wbb_pin_send),
      .o_wbb_pin_reuse  (wbb_pin_reuse),
      .o_wbb_rd         (wbb_rd),
      .o_wbb_rd_id      (wbb_rd_id),
      .i_wbb_rd_data    (wbb_rd_data),
      .i_wbb_mask       (wbb_mask),
      .o_fix_push       (fix_push),
      .o_fix            (fix_in),
      .o_fix_tag_row    (fix_tag_row_in),
      .o_fix_data       (fix_data_in),
      .i_fix_poison     (fix_head.poison),
      .i_fix_way        (fix_head.way),
      .i_fix_tag_row    (fix_head_row),
      .i_fix_data       (fix_head_data),
      .i_walk_cmd       (walk_cmd),
      .i_walk_first     (walk_first),
      .i_walk_mask      (walk_mask),
      .o_walk_res       (walk_res),
      .o_rsp_push       (rsp_push),
      .o_rsp            (rsp_in),
      .o_err_valid      (o_err_valid),
      .o_err            (o_err),
      .o_fix_done       (fix_done),
      .o_evt            (o_evt)
  );

  // ==========================================================================
  // Arrays
  // ==========================================================================

  hly_slice_arrays #(
      .SETS   (SETS),
      .ENTRY_W(ENTRY_W)
  ) u_arrays (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tag_en     (tag_en),
      .i_tag_we     (tag_we),
      .i_tag_set    (tag_set),
      .i_tag_wdata  (tag_wdata),
      .o_tag_rdata  (tag_rdata),
      .o_tag_single (tag_single),
      .o_tag_double (tag_double),
      .i_st_re      (st_re),
      .i_st_rset    (st_rset),
      .o_st_rdata   (st_rdata),
      .o_st_single  (st_single),
      .o_st_double  (st_double),
      .i_st_we      (st_we),
      .i_st_wset    (st_wset),
      .i_st_wdata   (st_wdata),
      .o_init_done  (o_init_done),
      .i_data_en    (data_en),
      .i_data_we    (data_we),
      .i_data_addr  (data_addr),
      .i_data_wdata (data_wdata),
      .o_data_rdata (data_rdata),
      .o_data_single(data_single),
      .o_data_double(data_double)
  );

  // ==========================================================================
  // Miss handling and buffers
  // ==========================================================================

  hly_slice_mshr #(
      .HOLD_LIMIT(HOLD_LIMIT)
  ) u_mshr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_age_limit      (i_cfg.age_limit),
      .i_rd_hold        (i_bw_vec.rd_hold),
      .i_rd_low         (i_bw_vec.rd_low),
      .o_at_cap         (o_at_cap),
      .i_cmd            (mshr_cmd),
      .i_busy           (mshr_busy),
      .i_blocked        (mshr_blocked),
      .o_valid          (mshr_valid),
      .o_la             (mshr_la),
      .o_locked         (mshr_locked),
      .o_lock_way       (mshr_lock_way),
      .o_serve_fill     (mshr_serve_fill),
      .o_fill_err       (mshr_fill_err),
      .o_install        (mshr_install),
      .o_prim_valid     (mshr_prim_valid),
      .o_prim           (mshr_prim),
      .o_ovl            (mshr_ovl),
      .o_ovl_id         (mshr_ovl_id),
      .o_ovl_free       (ovl_free),
      .o_ovl_free_id    (ovl_free_id),
      .o_free_gen_id    (free_gen_id),
      .o_free_host_id   (free_host_id),
      .o_free_gen_count (free_gen_count),
      .o_free_host_count(free_host_count),
      .o_fill_cand      (fill_cand),
      .o_fill_id        (fill_id),
      .i_fill_take      (fill_take),
      .o_replay_cand    (replay_cand),
      .o_replay_id      (replay_id),
      .o_replay_pend    (replay_pend),
      .i_replay_take    (replay_take),
      .i_fb_rd          (fb_rd),
      .i_fb_rd_id       (fb_rd_id),
      .o_fb_data        (fb_data),
      .o_mem_rd_valid   (o_mem_rd_valid),
      .o_mem_rd         (o_mem_rd),
      .i_mem_rd_ready   (i_mem_rd_ready),
      .i_fill_valid     (i_fill_valid),
      .i_fill           (i_fill)
  );

  hly_slice_pend u_pend (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_park      (park),
      .i_park_hdr  (park_hdr),
      .o_park_id   (park_id),
      .i_wr        (pend_wr),
      .i_wr_id     (pend_wr_id),
      .i_wr_payload(pend_wr_payload),
      .i_free      (pend_free_all),
      .i_hdr_id    (replay_pend),
      .i_rd        (pend_rd),
      .i_rd_id     (pend_rd_id),
      .o_rd_hdr    (replay_hdr),
      .o_rd_payload(pend_payload),
      .o_free_count(pend_free_count)
  );

  hly_slice_wbb u_wbb (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_age_limit   (i_cfg.age_limit),
      .i_wr_low      (i_bw_vec.wr_low),
      .i_put         (wbb_put),
      .i_put_data    (wbb_put_data),
      .i_pin_send    (wbb_pin_send),
      .i_pin_reuse   (wbb_pin_reuse),
      .i_rd          (wbb_rd),
      .i_rd_id       (wbb_rd_id),
      .o_rd_data     (wbb_rd_data),
      .o_valid       (wbb_valid),
      .o_flight      (wbb_flight),
      .o_full        (wbb_full),
      .o_mask        (wbb_mask),
      .o_la          (wbb_la),
      .o_free_count  (wbb_free_count),
      .o_mem_wr_valid(o_mem_wr_valid),
      .o_mem_wr      (o_mem_wr),
      .i_mem_wr_ready(i_mem_wr_ready),
      .i_wr_ack_valid(i_wr_ack_valid),
      .i_wr_ack      (i_wr_ack)
  );

  hly_slice_fix #(
      .ENTRY_W(ENTRY_W)
  ) u_fix (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_push        (fix_push),
      .i_fix         (fix_in),
      .i_tag_row     (fix_tag_row_in),
      .i_data        (fix_data_in),
      .o_valid       (fix_valid),
      .o_head        (fix_head),
      .o_head_tag_row(fix_head_row),
      .o_head_data   (fix_head_data),
      .i_take        (fix_take),
      .i_done        (fix_done),
      .o_hold_valid  (hold_valid),
      .o_hold_la     (hold_la),
      .o_free_count  (fix_free_count)
  );

  // Pending entries freed
  always_comb begin
    pend_free_all = pend_free;
    if (ovl_free) begin
      pend_free_all[ovl_free_id] = 1'b1;
    end
  end

  hly_slice_scrub #(
      .SETS(SETS)
  ) u_scrub (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_enable   (o_init_done),
      .i_interval (i_cfg.scrub_interval),
      .i_age_limit(i_cfg.age_limit),
      .o_valid    (scrub_valid),
      .o_aged     (scrub_aged),
      .o_set      (scrub_set),
      .o_way      (scrub_way),
      .i_take     (scrub_take)
  );

  hly_slice_walk #(
      .SLICES(SLICES),
      .SETS  (SETS)
  ) u_walk (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_age_limit  (i_cfg.age_limit),
      .i_start      (i_walk_start),
      .i_cmd        (i_walk),
      .o_cmd        (walk_cmd),
      .o_valid      (walk_valid),
      .o_aged       (walk_aged),
      .o_set        (walk_set),
      .o_slot       (walk_slot),
      .i_take       (walk_take),
      .o_first      (walk_first),
      .o_mask       (walk_mask),
      .i_res        (walk_res),
      .i_mshr_locked(mshr_locked),
      .i_mshr_la    (mshr_la),
      .i_wbb_valid  (wbb_valid),
      .o_done       (o_walk_done),
      .o_kept       (o_walk_kept)
  );

  // ==========================================================================
  // Response queue
  // ==========================================================================

  hly_slice_rsp_q u_rsp_q (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (rsp_push),
      .i_rsp      (rsp_in),
      .o_rsp_valid(o_rsp_valid),
      .o_rsp      (o_rsp),
      .i_rsp_ready(i_rsp_ready),
      .o_count    (rsp_count)
  );

  // ==========================================================================
  // Test hooks
  // ==========================================================================

`ifndef SYNTHESIS
  task automatic inject_data_flip(input int unsigned set, input int unsigned way,
                                  input int unsigned bit_idx);
    u_arrays.inject_data_flip(set, way, bit_idx);
  endtask

  task automatic inject_tag_flip(input int unsigned set, input int unsigned way,
                                 input int unsigned bit_idx);
    u_arrays.inject_tag_flip(set, way, bit_idx);
  endtask

  task automatic inject_state_flip(input int unsigned set, input int unsigned bit_idx);
    u_arrays.inject_state_flip(set, bit_idx);
  endtask
`endif

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  int unsigned taken_count;
  int unsigned answered_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_count    <= 0;
      answered_count <= 0;
    end else begin
      taken_count <= taken_count + 32'(i_host_valid && o_host_ready) +
          32'(i_stash_valid && o_stash_ready);
      answered_count <= answered_count + 32'(o_rsp_valid && i_rsp_ready);
    end
  end

  // No answer without request
  a_answered_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) answered_count <= taken_count);

  a_no_ready_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_init_done |-> !o_host_ready && !o_stash_ready);
`endif

endmodule
