// ============================================================================
// hly_slice_pipe.sv : slice tag, state and data pipeline
// ============================================================================

module hly_slice_pipe
  import hly_pkg::*;
  import hly_slice_pkg::*;
  import hly_slice_pipe_pkg::*;
#(
    parameter  int unsigned SLICE_ID = 0,
    parameter  int unsigned SLICES   = 8,
    parameter  int unsigned SETS     = 512,
    localparam int unsigned SB       = $clog2(SLICES),
    localparam int unsigned XB       = $clog2(SETS),
    localparam int unsigned TAG_BITS = LA_W - SB - XB,
    localparam int unsigned ENTRY_W  = TAG_BITS + PART_W
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input way_mask_t i_part_mask[PARTS],

    // Issue stage
    input op_t      i_op,
    input payload_t i_payload,
    input payload_t i_pend_payload,

    // Tag RAM
    output logic                         o_tag_en,
    output logic                         o_tag_we,
    output logic [  XB-1:0]              o_tag_set,
    output logic [WAYS-1:0][ENTRY_W-1:0] o_tag_wdata,
    input  logic [WAYS-1:0][ENTRY_W-1:0] i_tag_rdata,
    input  logic [WAYS-1:0]              i_tag_single,
    input  logic [WAYS-1:0]              i_tag_double,

    // State array
    output logic                    o_st_re,
    output logic           [XB-1:0] o_st_rset,
    output logic                    o_st_we,
    output logic           [XB-1:0] o_st_wset,
    output hly_set_state_t          o_st_wdata,
    input  hly_set_state_t          i_st_rdata,
    input  logic                    i_st_single,
    input  logic                    i_st_double,

    // Data RAM
    output logic                   o_data_en,
    output logic                   o_data_we,
    output logic  [  XB+WAY_W-1:0] o_data_addr,
    output line_t                  o_data_wdata,
    input  line_t                  i_data_rdata,
    input  logic  [DATA_WORDS-1:0] i_data_single,
    input  logic  [DATA_WORDS-1:0] i_data_double,

    // MSHRs and fill buffer
    input  mshr_vec_t i_mshr_valid,
    input  la_t       i_mshr_la        [MSHRS],
    input  mshr_vec_t i_mshr_locked,
    input  way_t      i_mshr_lock_way  [MSHRS],
    input  mshr_vec_t i_mshr_serve_fill,
    input  mshr_vec_t i_mshr_fill_err,
    input  mshr_vec_t i_mshr_install,
    input  mshr_vec_t i_mshr_prim_valid,
    input  mshr_id_t  i_free_gen_id,
    input  mshr_id_t  i_free_host_id,
    output mshr_cmd_t o_mshr_cmd,
    output logic      o_fb_rd,
    output mshr_id_t  o_fb_rd_id,
    input  line_t     i_fb_data,

    // Pending buffer
    output logic      o_park,
    output req_hdr_t  o_park_hdr,
    output logic      o_pend_wr,
    output pend_id_t  o_pend_wr_id,
    output payload_t  o_pend_wr_payload,
    input  pend_id_t  i_park_id,
    output pend_vec_t o_pend_free,

    // Write-back buffer
    input  wbb_vec_t i_wbb_valid,
    input  wbb_vec_t i_wbb_flight,
    input  wbb_vec_t i_wbb_full,
    input  la_t      i_wbb_la       [WBB_ENTRIES],
    output wbb_put_t o_wbb_put,
    output line_t    o_wbb_put_data,
    output wbb_vec_t o_wbb_pin_send,
    output wbb_vec_t o_wbb_pin_reuse,
    output logic     o_wbb_rd,
    output wbb_id_t  o_wbb_rd_id,
    input  line_t    i_wbb_rd_data,
    input  mask_t    i_wbb_mask     [WBB_ENTRIES],

    // Correction queue
    output logic                          o_fix_push,
    output fix_t                          o_fix,
    output logic  [WAYS-1:0][ENTRY_W-1:0] o_fix_tag_row,
    output line_t                         o_fix_data,
    input  logic                          i_fix_poison,
    input  way_t                          i_fix_way,
    input  logic  [WAYS-1:0][ENTRY_W-1:0] i_fix_tag_row,
    input  line_t                         i_fix_data,

    // Maintenance walker
    input  hly_walk_cmd_t                  i_walk_cmd,
    input  logic          [WALK_SLOTS-1:0] i_walk_first,
    input  way_mask_t                      i_walk_mask [WALK_SLOTS],
    output walk_res_t                      o_walk_res,

    // Responses and errors
    output logic           o_rsp_push,
    output hly_rsp_t       o_rsp,
    output logic           o_err_valid,
    output hly_err_t       o_err,
    output logic           o_fix_done,
    output hly_slice_evt_t o_evt
);

  typedef logic [XB-1:0] set_t;
  typedef logic [TAG_BITS-1:0] ltag_t;
  typedef logic [WAYS-1:0][ENTRY_W-1:0] tag_row_t;


  // ==========================================================================
  // Stage registers
  // ==========================================================================

  op_t       op_r           [       1:ST_LAST];
  payload_t  pay_r          [       2:ST_LAST];
  payload_t  pay_new_r;
  payload_t  pay_s1;
  payload_t  pay5x;
  dec_t      dec_r          [ST_WRITE:ST_LAST];
  dec_t      dec_s3;

  logic      mshr_hit_r;
  mshr_id_t  mshr_hit_id_r;
  logic      mshr_hit3_r;
  mshr_id_t  mshr_hit_id3_r;
  wbb_vec_t  wmatch3_r;
  way_mask_t locked3_r;
  wbb_vec_t  vmatch_r       [ST_BUF_RD:ST_RSP];
  logic      ecc_bad;
  logic      ecc_fixed;

  // Stage records
  always_ff @(posedge i_clk) begin
    op_r[1] <= i_op;
    for (int unsigned stage = 2; stage <= ST_LAST; stage++) begin
      op_r[stage] <= op_r[stage-1];
    end
    if (!i_rst_n) begin
      for (int unsigned stage = 1; stage <= ST_LAST; stage++) begin
        op_r[stage].valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pay_new_r <= i_payload;
    pay_r[2]  <= pay_s1;
    for (int unsigned stage = 3; stage <= ST_LAST; stage++) begin
      pay_r[stage] <= (stage == ST_BUF_RD + 1) ? pay5x : pay_r[stage-1];
    end
    dec_r[ST_WRITE] <= dec_s3;
    for (int unsigned stage = ST_WRITE + 1; stage <= ST_LAST; stage++) begin
      dec_r[stage] <= dec_r[stage-1];
    end
  end

  assign pay_s1 = (op_r[1].replay || op_r[1].ovl) ? i_pend_payload : pay_new_r;

  // ==========================================================================
  // Stage 1: array reads and MSHR search
  // ==========================================================================

  // Partition mask at issue
  way_mask_t part_mask1_r;
  way_mask_t part_mask2_r;
  way_mask_t part_mask3_r;
  way_mask_t part_mask4_r;

  always_ff @(posedge i_clk) begin
    part_mask1_r <= i_part_mask[i_op.hdr.part];
    part_mask2_r <= part_mask1_r;
    part_mask3_r <= part_mask2_r;
    part_mask4_r <= part_mask3_r;
  end

  logic     mshr_hit_s1;
  mshr_id_t mshr_hit_id_s1;

  always_comb begin
    mshr_hit_s1    = 1'b0;
    mshr_hit_id_s1 = '0;
    for (int unsigned idx = 0; idx < MSHRS; idx++) begin
      if (i_mshr_valid[idx] && i_mshr_la[idx] == op_r[1].la) begin
        mshr_hit_s1    = 1'b1;
        mshr_hit_id_s1 = mshr_id_t'(idx);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    mshr_hit_r     <= mshr_hit_s1;
    mshr_hit_id_r  <= mshr_hit_id_s1;
    mshr_hit3_r    <= mshr_hit_r;
    mshr_hit_id3_r <= mshr_hit_id_r;
  end

  // ==========================================================================
  // Stage 2: write-back buffer search and locked ways
  // ==========================================================================

  wbb_vec_t  wmatch_s2;
  wbb_vec_t  wwait_s2;
  wbb_id_t   newest_s2;
  wbb_id_t   newest3_r;
  way_mask_t locked_s2;

  always_comb begin
    for (int unsigned idx = 0; idx < WBB_ENTRIES; idx++) begin
      wmatch_s2[idx] = i_wbb_valid[idx] && (i_wbb_la[idx] == op_r[2].la);
    end

    // A replay may take the way its own MSHR locks, or a one-way partition
    // could never install its parked full-line write
    locked_s2 = '0;
    for (int unsigned idx = 0; idx < MSHRS; idx++) begin
      if (i_mshr_locked[idx] && i_mshr_la[idx][SB+XB-1:SB] == op_r[2].la[SB+XB-1:SB] &&
          !(op_r[2].replay && op_r[2].mshr == mshr_id_t'(idx))) begin
        locked_s2[i_mshr_lock_way[idx]] = 1'b1;
      end
    end
  end

  // Newest entry of line
  always_comb begin
    wwait_s2  = wmatch_s2 & ~i_wbb_flight;
    newest_s2 = '0;
    for (int idx = WBB_ENTRIES - 1; idx >= 0; idx--) begin
      if (wwait_s2 != '0 ? wwait_s2[idx] : wmatch_s2[idx]) begin
        newest_s2 = WBB_W'(idx);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    wmatch3_r <= wmatch_s2;
    newest3_r <= newest_s2;
    locked3_r <= locked_s2;
  end

  // ==========================================================================
  // Stage 3: compare, victim choice and decision
  // ==========================================================================

  mshr_cmd_t      cmd_s3;
  logic           park_s3;
  logic           alloc_host_s3;
  hly_set_state_t st_new;
  tag_row_t       tag_new;
  walk_res_t      walk_res_s3;
  walk_res_t      walk_res_r;
  way_mask_t      match_s3;
  way_mask_t      match4_r;

  hly_slice_decide #(
      .SLICE_ID(SLICE_ID),
      .SLICES  (SLICES),
      .SETS    (SETS)
  ) u_decide (
      .i_op_valid       (op_r[ST_DECIDE].valid),
      .i_op_kind        (op_r[ST_DECIDE].kind),
      .i_op_replay      (op_r[ST_DECIDE].replay),
      .i_op_host_pool   (op_r[ST_DECIDE].host_pool),
      .i_op_tag_rd      (op_r[ST_DECIDE].tag_rd),
      .i_op_mshr        (op_r[ST_DECIDE].mshr),
      .i_op_pend        (op_r[ST_DECIDE].pend),
      .i_op_way         (op_r[ST_DECIDE].way),
      .i_op_la          (op_r[ST_DECIDE].la),
      .i_op_hdr         (op_r[ST_DECIDE].hdr),
      .i_part_mask      (part_mask3_r),
      .i_locked         (locked3_r),
      .i_tag_rdata      (i_tag_rdata),
      .i_tag_single     (i_tag_single),
      .i_tag_double     (i_tag_double),
      .i_st_rdata       (i_st_rdata),
      .i_st_single      (i_st_single),
      .i_st_double      (i_st_double),
      .i_mshr_hit       (mshr_hit3_r),
      .i_mshr_hit_id    (mshr_hit_id3_r),
      .i_mshr_serve_fill(i_mshr_serve_fill),
      .i_mshr_fill_err  (i_mshr_fill_err),
      .i_mshr_install   (i_mshr_install),
      .i_mshr_prim_valid(i_mshr_prim_valid),
      .i_wmatch         (wmatch3_r),
      .i_newest         (newest3_r),
      .i_wbb_valid      (i_wbb_valid),
      .i_wbb_flight     (i_wbb_flight),
      .i_wbb_full       (i_wbb_full),
      .i_fix_poison     (i_fix_poison),
      .i_fix_way        (i_fix_way),
      .i_walk_cmd       (i_walk_cmd),
      .i_walk_first     (i_walk_first[op_r[ST_DECIDE].walk_slot]),
      .i_walk_mask      (i_walk_mask[op_r[ST_DECIDE].walk_slot]),
      .o_walk_res       (walk_res_s3),
      .o_dec            (dec_s3),
      .o_cmd            (cmd_s3),
      .o_park           (park_s3),
      .o_alloc_host     (alloc_host_s3),
      .o_st_new         (st_new),
      .o_tag_new        (tag_new),
      .o_match          (match_s3)
  );

  // ==========================================================================
  // Stage 4: array writes and buffer updates
  // ==========================================================================

  hly_set_state_t st_new4_r;
  tag_row_t       tag_new4_r;
  mshr_cmd_t      cmd4_r;
  logic           park4_r;
  logic           pend_wr5_r;
  pend_id_t       pend_wr_id5_r;
  logic           alloc_host4_r;
  logic           tag_we5_r;
  tag_row_t       tag_wdata5_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_res_r <= '0;
    end else begin
      walk_res_r      <= walk_res_s3;
      walk_res_r.slot <= op_r[ST_DECIDE].walk_slot;
    end
  end

  assign o_walk_res = walk_res_r;

  always_ff @(posedge i_clk) begin
    st_new4_r     <= st_new;
    tag_new4_r    <= tag_new;
    cmd4_r        <= cmd_s3;
    park4_r       <= park_s3;
    alloc_host4_r <= alloc_host_s3;
    match4_r      <= match_s3;
  end


  always_comb begin
    o_mshr_cmd = '0;
    if (op_r[ST_WRITE].valid) begin
      o_mshr_cmd = cmd4_r;
      if (cmd4_r.alloc) begin
        o_mshr_cmd.id = alloc_host4_r ? i_free_host_id : i_free_gen_id;
      end
      o_mshr_cmd.pend = i_park_id;
      if (!op_r[ST_WRITE].replay) begin
        o_mshr_cmd.ovl_id = i_park_id;
      end
    end
  end

  // Overlay entry choice
  assign o_park     = op_r[ST_WRITE].valid &&
      (park4_r || (dec_r[ST_WRITE].ovl_park && !op_r[ST_WRITE].replay));
  assign o_park_hdr = op_r[ST_WRITE].hdr;

  always_comb begin
    o_pend_free = '0;
    if (op_r[ST_WRITE].valid && cmd4_r.pop && !cmd4_r.keep) begin
      o_pend_free[op_r[ST_WRITE].pend] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_wr5_r <= 1'b0;
    end else begin
      pend_wr5_r <= o_park || (op_r[ST_WRITE].valid && dec_r[ST_WRITE].ovl_park);
    end
  end

  always_ff @(posedge i_clk) begin
    pend_wr_id5_r <= (op_r[ST_WRITE].replay && dec_r[ST_WRITE].ovl_park) ? op_r[ST_WRITE].pend :
        i_park_id;
  end

  // The tag write is held one more stage, so that it meets the op issued four
  // cycles later, as the late data write does. The correction row is taken
  // here because the queue head moves on once the correction is done.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_we5_r <= 1'b0;
    end else begin
      tag_we5_r <= op_r[ST_WRITE].valid && (dec_r[ST_WRITE].tag_wr ||
          (op_r[ST_WRITE].kind == KIND_FIX && op_r[ST_WRITE].tag_wr));
    end
  end

  always_ff @(posedge i_clk) begin
    tag_wdata5_r <= (op_r[ST_WRITE].kind == KIND_FIX) ? i_fix_tag_row : tag_new4_r;
  end

  // Tag RAM ports
  always_comb begin
    o_tag_en    = 1'b0;
    o_tag_we    = 1'b0;
    o_tag_set   = op_r[1].la[SB+XB-1:SB];
    o_tag_wdata = tag_wdata5_r;
    if (tag_we5_r) begin
      o_tag_en  = 1'b1;
      o_tag_we  = 1'b1;
      o_tag_set = op_r[ST_TAG_WR].la[SB+XB-1:SB];
    end else if (op_r[1].valid && op_r[1].tag_rd) begin
      o_tag_en = 1'b1;
    end
  end

  assign o_st_re    = op_r[1].valid;
  assign o_st_rset  = op_r[1].la[SB+XB-1:SB];
  assign o_st_we    = op_r[ST_WRITE].valid && dec_r[ST_WRITE].st_wr;
  assign o_st_wset  = op_r[ST_WRITE].la[SB+XB-1:SB];
  assign o_st_wdata = st_new4_r;

  // Victim in write-back buffer
  always_ff @(posedge i_clk) begin
    for (int unsigned idx = 0; idx < WBB_ENTRIES; idx++) begin
      vmatch_r[ST_BUF_RD][idx] <= dec_r[ST_WRITE].evict && i_wbb_valid[idx] &&
          (i_wbb_la[idx] == dec_r[ST_WRITE].victim_la);
    end
    for (int unsigned stage = ST_BUF_RD + 1; stage <= ST_RSP; stage++) begin
      vmatch_r[stage] <= vmatch_r[stage-1];
    end
  end

  // Array events
  always_comb begin
    o_evt = '0;
    if (op_r[ST_WRITE].valid) begin
      o_evt = dec_r[ST_WRITE].evt;
    end
  end

  assign o_fix_done = op_r[ST_WRITE].valid && op_r[ST_WRITE].kind == KIND_FIX;

  // ==========================================================================
  // Stage 5: buffer reads
  // ==========================================================================

  assign o_fb_rd = op_r[ST_BUF_RD].valid && dec_r[ST_BUF_RD].fb_rd;
  assign o_fb_rd_id = op_r[ST_BUF_RD].mshr;

  // Newest entry read
  assign o_wbb_rd    = op_r[ST_DECIDE].valid && op_r[ST_DECIDE].kind == KIND_LOOKUP &&
      (wmatch3_r != '0);
  assign o_wbb_rd_id = newest3_r;

  always_comb begin
    pay5x = pay_r[ST_BUF_RD];
    if (dec_r[ST_BUF_RD].wbb_older) begin
      pay5x.data = (i_wbb_rd_data & ~bit_mask(pay_r[ST_BUF_RD].mask)) |
          (pay_r[ST_BUF_RD].data & bit_mask(pay_r[ST_BUF_RD].mask));
      pay5x.mask = pay_r[ST_BUF_RD].mask | i_wbb_mask[dec_r[ST_BUF_RD].wbb_id];
    end else if (dec_r[ST_BUF_RD].wbb_load) begin
      pay5x.data = i_wbb_rd_data;
      pay5x.mask = i_wbb_mask[dec_r[ST_BUF_RD].wbb_id];
    end
  end

  assign o_pend_wr = pend_wr5_r;
  assign o_pend_wr_id = pend_wr_id5_r;
  assign o_pend_wr_payload = pay5x;

  assign o_wbb_pin_reuse = (op_r[ST_DECIDE].valid ? wmatch3_r : '0) |
      (op_r[ST_WRITE].valid ? dec_r[ST_WRITE].wmatch : '0) |
      (op_r[ST_BUF_RD].valid ? dec_r[ST_BUF_RD].wmatch : '0);

  // ==========================================================================
  // Stage 7: response, write-back puts, merge
  // ==========================================================================

  payload_t pay7;
  mask_t    own_mask6_r;
  mask_t    own_mask7_r;
  line_t    merged;
  line_t    fb_merged;
  line_t    wr_data_r;
  logic     wr_cancel_r;
  wbb_vec_t put_match;
  wbb_vec_t put_same;
  wbb_vec_t put_wait;
  wbb_vec_t put_flight;

  assign pay7 = pay_r[ST_RSP];

  // A write hit merges only its own bytes into the line. Its payload may also
  // hold the bytes of an older write-back in flight, for the put that replaces
  // a merge cancelled by an uncorrectable word.
  always_ff @(posedge i_clk) begin
    own_mask6_r <= pay_r[ST_BUF_RD].mask;
    own_mask7_r <= own_mask6_r;
  end

  assign ecc_bad = op_r[ST_RSP].valid && dec_r[ST_RSP].ecc_chk && (i_data_double != '0);
  assign ecc_fixed = op_r[ST_RSP].valid && dec_r[ST_RSP].ecc_chk && (i_data_single != '0);
  assign merged = (i_data_rdata & ~bit_mask(own_mask7_r)) | (pay7.data & bit_mask(own_mask7_r));
  assign fb_merged = op_r[ST_RSP].ovl ? ((i_fb_data & ~bit_mask(
      pay7.mask
  )) | (pay7.data & bit_mask(
      pay7.mask
  ))) : i_fb_data;

  always_ff @(posedge i_clk) begin
    unique case (dec_r[ST_RSP].wr_src)
      WR_MERGE: wr_data_r <= merged;
      WR_FB:    wr_data_r <= fb_merged;
      default:  wr_data_r <= pay7.data;
    endcase
    wr_cancel_r <= ecc_bad && dec_r[ST_RSP].wr_src == WR_MERGE;
  end

  // Response stage
  always_comb begin
    o_rsp_push = op_r[ST_RSP].valid && dec_r[ST_RSP].rsp;
    o_rsp.src  = op_r[ST_RSP].hdr.src;
    o_rsp.tag  = op_r[ST_RSP].hdr.tag;
    o_rsp.err  = dec_r[ST_RSP].rsp_err;
    unique case (dec_r[ST_RSP].rsp_src)
      RSP_RAM: begin
        o_rsp.data = i_data_rdata;
        o_rsp.err  = dec_r[ST_RSP].rsp_err || (i_data_double != '0);
      end
      RSP_FB:  o_rsp.data = fb_merged;
      RSP_WBB: o_rsp.data = pay7.data;
      default: o_rsp.data = '0;
    endcase
  end

  // Write-back buffer put
  always_comb begin
    o_wbb_put      = '0;
    o_wbb_put_data = pay7.data;
    put_match      = dec_r[ST_RSP].put_req ? dec_r[ST_RSP].wmatch : vmatch_r[ST_RSP];
    o_wbb_put.la   = dec_r[ST_RSP].put_req ? op_r[ST_RSP].la : dec_r[ST_RSP].victim_la;
    o_wbb_put.mask = pay7.mask;
    o_wbb_put.part = dec_r[ST_RSP].put_req ? op_r[ST_RSP].hdr.part : dec_r[ST_RSP].victim_part;
    o_wbb_put.iso  = dec_r[ST_RSP].put_req && op_r[ST_RSP].hdr.iso;
    if (dec_r[ST_RSP].evict) begin
      o_wbb_put_data = i_data_rdata;
      o_wbb_put.mask = '1;
    end
    if (dec_r[ST_RSP].put_req && ecc_bad) begin
      o_wbb_put.mask = pay7.mask;
    end
    o_wbb_put.valid = op_r[ST_RSP].valid && ((dec_r[ST_RSP].evict && !ecc_bad) || dec_r[ST_RSP].put_req ||
                                    (ecc_bad && dec_r[ST_RSP].wr_src == WR_MERGE));
    if (ecc_bad && dec_r[ST_RSP].wr_src == WR_MERGE) begin
      put_match      = dec_r[ST_RSP].wmatch;
      o_wbb_put.la   = op_r[ST_RSP].la;
      o_wbb_put.part = op_r[ST_RSP].hdr.part;
      o_wbb_put.iso  = op_r[ST_RSP].hdr.iso;
      o_wbb_put_data = pay7.data;
    end

    // Entry still same line
    for (int unsigned idx = 0; idx < WBB_ENTRIES; idx++) begin
      put_same[idx] = i_wbb_valid[idx] && (i_wbb_la[idx] == o_wbb_put.la);
    end
    put_wait = put_match & put_same & ~i_wbb_flight;
    put_flight = put_match & put_same & i_wbb_flight;
    o_wbb_put.merge = (put_wait != '0);
    for (int idx = WBB_ENTRIES - 1; idx >= 0; idx--) begin
      if (put_wait[idx]) begin
        o_wbb_put.target = WBB_W'(idx);
      end
      if (put_flight[idx]) begin
        o_wbb_put.older = WBB_W'(idx);
      end
    end
    o_wbb_put.older_valid = (put_flight != '0);
  end

  // An op that may put bytes holds its line's entries from the decision to
  // the put, so an entry seen waiting is still waiting when it merges or is
  // copied into a newer one.
  always_comb begin
    o_wbb_pin_send = '0;
    if (op_r[ST_DECIDE].valid && op_r[ST_DECIDE].rsv_wbb) begin
      o_wbb_pin_send = wmatch3_r;
    end
    for (int unsigned stage = ST_WRITE; stage <= ST_RSP; stage++) begin
      if (op_r[stage].valid && op_r[stage].rsv_wbb) begin
        o_wbb_pin_send |= dec_r[stage].wmatch;
      end
    end
    for (int unsigned stage = ST_BUF_RD; stage <= ST_RSP; stage++) begin
      if (op_r[stage].valid) begin
        o_wbb_pin_send |= vmatch_r[stage];
      end
    end
  end

  // Correction queue push
  tag_row_t tag_fix4_r;
  tag_row_t tag_fix5_r;
  tag_row_t tag_fix6_r;
  tag_row_t tag_fix7_r;

  always_ff @(posedge i_clk) begin
    tag_fix4_r <= i_tag_rdata;
    tag_fix5_r <= tag_fix4_r;
    tag_fix6_r <= tag_fix5_r;
    tag_fix7_r <= tag_fix6_r;
  end

  always_comb begin
    o_fix = '0;
    o_fix.la = op_r[ST_RSP].la;
    o_fix.way = dec_r[ST_RSP].way;
    o_fix.tag_fix = op_r[ST_RSP].valid && dec_r[ST_RSP].fix_tag;
    o_fix.data_fix = ecc_fixed && !ecc_bad && dec_r[ST_RSP].fixable &&
        op_r[ST_RSP].hdr.op != OP_CONSUME;
    o_fix.poison = ecc_bad && (dec_r[ST_RSP].fixable || dec_r[ST_RSP].wr_src == WR_MERGE) &&
        !dec_r[ST_RSP].poisoned;
    o_fix_push = o_fix.tag_fix || o_fix.data_fix || o_fix.poison;
    o_fix_tag_row = tag_fix7_r;
    o_fix_data = i_data_rdata;
  end

  // Error reports
  always_comb begin
    o_err_valid = 1'b0;
    o_err       = '0;
    o_err.src   = ERR_SRC_W'(ERR_SRC_SLICE + SLICE_ID);
    o_err.addr  = {op_r[ST_RSP].la, LINE_OFF_W'(0)};
    if (op_r[ST_RSP].kind == KIND_SCRUB || (dec_r[ST_RSP].err_victim && (ecc_bad || ecc_fixed))) begin
      o_err.addr = {dec_r[ST_RSP].victim_la, LINE_OFF_W'(0)};
    end
    if (op_r[ST_RSP].valid) begin
      if (ecc_bad && !dec_r[ST_RSP].poisoned) begin
        o_err_valid = 1'b1;
        o_err.cause = ERR_ECC_UNCORR;
      end else if (dec_r[ST_RSP].rsp && dec_r[ST_RSP].rsp_err) begin
        o_err_valid = 1'b1;
        o_err.cause = ERR_POISON_READ;
      end else if (dec_r[ST_RSP].err_tag) begin
        o_err_valid = 1'b1;
        o_err.cause = ERR_TAG_UNCORR;
      end else if (ecc_fixed || dec_r[ST_RSP].ecc_corr) begin
        o_err_valid = 1'b1;
        o_err.cause = ERR_ECC_CORR;
      end
    end
  end

  // ==========================================================================
  // Data RAM: early access in stage 4, late write in stage 8
  // ==========================================================================



  always_comb begin
    o_data_en    = 1'b0;
    o_data_we    = 1'b0;
    o_data_addr  = {op_r[ST_WRITE].la[SB+XB-1:SB], dec_r[ST_WRITE].way};
    o_data_wdata = wr_data_r;
    if (op_r[ST_DATA_WR].valid && dec_r[ST_DATA_WR].data_wr && !wr_cancel_r) begin
      o_data_en   = 1'b1;
      o_data_we   = 1'b1;
      o_data_addr = {op_r[ST_DATA_WR].la[SB+XB-1:SB], dec_r[ST_DATA_WR].way};
    end else if (op_r[ST_WRITE].valid && op_r[ST_WRITE].kind == KIND_FIX && op_r[ST_WRITE].data_early) begin
      o_data_en    = 1'b1;
      o_data_we    = 1'b1;
      o_data_addr  = {op_r[ST_WRITE].la[SB+XB-1:SB], op_r[ST_WRITE].way};
      o_data_wdata = i_fix_data;
    end else if (op_r[ST_WRITE].valid && dec_r[ST_WRITE].data_rd) begin
      o_data_en = 1'b1;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_data_port_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(op_r[ST_DATA_WR].valid && dec_r[ST_DATA_WR].data_wr && op_r[ST_WRITE].valid && (dec_r[ST_WRITE].data_rd ||
        (op_r[ST_WRITE].kind == KIND_FIX && op_r[ST_WRITE].data_early))));

  a_tag_port_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tag_we5_r && op_r[1].valid && op_r[1].tag_rd));

  a_tag_write_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_we5_r |-> op_r[ST_TAG_WR].valid && op_r[ST_TAG_WR].tag_wr);

  a_late_write_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      op_r[ST_DATA_WR].valid && dec_r[ST_DATA_WR].data_wr |-> op_r[ST_DATA_WR].data_late);

  a_early_read_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      op_r[ST_WRITE].valid && dec_r[ST_WRITE].data_rd |-> op_r[ST_WRITE].data_early);

  a_install_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      op_r[ST_WRITE].valid && dec_r[ST_WRITE].tag_wr |-> op_r[ST_WRITE].tag_wr);

  a_put_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wbb_put.valid && !o_wbb_put.merge |-> op_r[ST_RSP].rsv_wbb);

  a_rsp_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_push |-> op_r[ST_RSP].rsv_rsp);

  a_park_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_park |-> op_r[ST_WRITE].rsv_pend);

  a_overlay_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      op_r[ST_DECIDE].valid && dec_s3.wbb_load |-> o_wbb_rd);

  a_alloc_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mshr_cmd.alloc |-> op_r[ST_WRITE].rsv_mshr);

  // One way per line
  logic install4;

  assign install4 = op_r[ST_WRITE].valid && dec_r[ST_WRITE].tag_wr &&
      (op_r[ST_WRITE].kind == KIND_LOOKUP || op_r[ST_WRITE].kind == KIND_FILL);

  a_one_way_per_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) op_r[ST_WRITE].valid |-> $onehot0(
      match4_r
  ));

  a_install_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      install4 |-> (match4_r & ~(way_mask_t'(1) << dec_r[ST_WRITE].way)) == '0);

  // Mask invariant at issue
  a_install_in_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      install4 |-> part_mask4_r[dec_r[ST_WRITE].way]);

`endif

endmodule
