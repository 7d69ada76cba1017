// ============================================================================
// hly_slice_mshr_formal.sv : MSHR lists and pending buffer, per-line order
// ============================================================================

module hly_slice_mshr_formal
  import hly_pkg::*;
  import hly_slice_pipe_pkg::*;
#(
    parameter int unsigned LINE_SEL_W  = 2,
    parameter int unsigned SERVE_BOUND = 1,
    parameter int unsigned GAP         = 1
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input age_t                      i_age_limit,
    input logic                      i_new,
    input logic     [LINE_SEL_W-1:0] i_new_line,
    input logic                      i_replay_take,
    input logic                      i_fill_take,
    input logic                      i_fix_take,
    input logic                      i_scrub_take,
    input logic                      i_walk_take,
    input logic     [LINE_SEL_W-1:0] i_visit_line,
    input logic                      i_stash_wait,
    input logic     [LINE_SEL_W-1:0] i_stash_line,
    input logic                      i_stash_take,
    input logic                      i_push,
    input logic     [           1:0] i_outcome,
    input logic                      i_ovl,
    input logic                      i_install,
    input logic                      i_host,
    input logic                      i_stop_fill,
    input way_t                      i_way,
    input logic                      i_mem_rd_ready,
    input logic                      i_fill_valid,
    input mshr_id_t                  i_fill_id,
    input logic                      i_fill_err,
    input req_hdr_t                  i_prim,
    input logic     [     PARTS-1:0] i_rd_hold,
    input logic     [     PARTS-1:0] i_rd_low
);

  localparam int unsigned STAGES = ST_WRITE;
  localparam int unsigned TAIL = ST_LAST - 1 - ST_WRITE;
  localparam int unsigned LINES = 2 ** LINE_SEL_W;

  // With the stash share a set is held for the slice's whole interlock,
  // otherwise only for the stages that reach the MSHRs, which allows more
  // traces.
`ifdef SHARE
  localparam int unsigned LOCK = ST_LAST - 1;
`else
  localparam int unsigned LOCK = ST_WRITE;
`endif
  localparam int unsigned RSV_W = FIX_W + $clog2(STAGES + 1);
  localparam int unsigned TICKET_W = PEND_W + 1;
  localparam int unsigned FIX_PTR_W = $clog2(FIX_DEPTH);

  typedef logic [TICKET_W-1:0] ticket_t;

  typedef enum logic [2:0] {
    REC_NEW    = 3'd0,
    REC_REPLAY = 3'd1,
    REC_FILL   = 3'd2,
    REC_FIX    = 3'd3,
    REC_SCRUB  = 3'd4,
    REC_WALK   = 3'd5,
    REC_STASH  = 3'd6
  } rec_kind_e;

  // Outcomes chosen at the write stage, any other answers the op
  localparam logic [1:0] OUT_READ = 2'd1;
  localparam logic [1:0] OUT_WRITE = 2'd2;

  typedef struct packed {
    logic      valid;
    rec_kind_e kind;
    mshr_id_t  mshr;
    pend_id_t  pend;
    la_t       la;
    logic      hit;
    mshr_id_t  hit_id;
  } rec_t;

  localparam logic [1:0] MS_WAIT = 2'd1;
  localparam logic [1:0] MS_FILLED = 2'd2;
  localparam logic [1:0] MS_REPLAY = 2'd3;

  // MSHR file and pending buffer
  mshr_cmd_t              cmd;
  mshr_vec_t              busy;
  mshr_vec_t              blocked_r;
  mshr_vec_t              blocked_nxt;
  mshr_vec_t              mshr_valid;
  la_t                    mshr_la          [       MSHRS];
  mshr_vec_t              mshr_ovl;
  pend_id_t               mshr_ovl_id      [       MSHRS];
  logic                   ovl_free;
  pend_id_t               ovl_free_id;
  mshr_id_t               free_gen_id;
  mshr_id_t               free_host_id;
  logic                   fill_cand;
  mshr_id_t               fill_id;
  logic                   replay_cand;
  mshr_id_t               replay_id;
  pend_id_t               replay_pend;
  logic                   mem_rd_valid;
  hly_mem_rd_t            mem_rd;
  hly_fill_t              fill;

  logic                   park;
  pend_id_t               park_id;
  pend_vec_t              pend_free;
  logic        [PEND_W:0] pend_free_count;

  // Correction queue
  logic                   fix_push;
  fix_t                   fix_in;
  logic                   fix_valid;
  fix_t                   fix_head;
  logic                   fix_done;
  logic [FIX_DEPTH-1:0]   hold_valid;
  la_t                    hold_la          [   FIX_DEPTH];
  logic [    FIX_W-1:0]   fix_free_count;
  logic [    RSV_W-1:0]   fix_reserved;
  logic                   fix_room;
  logic                   fix_line_free;
  logic                   fix_ready;

  // Environment
  logic                   started_r = 1'b0;
  rec_t                   rec_r            [      STAGES];
  rec_t                   issue_rec;
  la_t                    new_la;
  la_t                    stash_la;
  logic        [TAIL-1:0] tail_valid_r;
  logic        [TAIL-1:0] tail_stash_r;
  la_t                    tail_la_r        [        TAIL];
  logic        [LOCK-1:0] lock_valid;
  logic        [LOCK-1:0] lock_stash;
  la_t                    lock_la          [        LOCK];
  logic                   issue_line_free;
  logic                   issue_held;
  rec_t                   wr_rec;
  mshr_vec_t              outstanding_r;

  // Reference lists
  pend_vec_t              parked_r;
  pend_vec_t              parked_nxt;
  mshr_id_t               owner_r          [PEND_ENTRIES];
  ticket_t                ticket_r         [PEND_ENTRIES];
  ticket_t                next_ticket_r    [       MSHRS];
  ticket_t                head_ticket_r    [       MSHRS];
  ticket_t                count            [       MSHRS];

  // ==========================================================================
  // Units
  // ==========================================================================

  hly_slice_mshr u_mshr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_age_limit      (i_age_limit),
      .i_rd_hold        (i_rd_hold),
      .i_rd_low         (i_rd_low),
      .o_at_cap         (),
      .i_cmd            (cmd),
      .i_busy           (busy),
      .i_blocked        (blocked_r),
      .o_valid          (mshr_valid),
      .o_la             (mshr_la),
      .o_locked         (),
      .o_lock_way       (),
      .o_serve_fill     (),
      .o_fill_err       (),
      .o_install        (),
      .o_prim_valid     (),
      .o_ovl            (mshr_ovl),
      .o_ovl_id         (mshr_ovl_id),
      .o_ovl_free       (ovl_free),
      .o_ovl_free_id    (ovl_free_id),
      .o_prim           (),
      .o_free_gen_id    (free_gen_id),
      .o_free_host_id   (free_host_id),
      .o_free_gen_count (),
      .o_free_host_count(),
      .o_fill_cand      (fill_cand),
      .o_fill_id        (fill_id),
      .i_fill_take      (i_fill_take),
      .o_replay_cand    (replay_cand),
      .o_replay_id      (replay_id),
      .o_replay_pend    (replay_pend),
      .i_replay_take    (i_replay_take),
      .i_fb_rd          (1'b0),
      .i_fb_rd_id       ('0),
      .o_fb_data        (),
      .o_mem_rd_valid   (mem_rd_valid),
      .o_mem_rd         (mem_rd),
      .i_mem_rd_ready   (i_mem_rd_ready),
      .i_fill_valid     (i_fill_valid),
      .i_fill           (fill)
  );

  hly_slice_pend u_pend (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_park      (park),
      .i_park_hdr  ('0),
      .o_park_id   (park_id),
      .i_wr        (1'b0),
      .i_wr_id     ('0),
      .i_wr_payload('0),
      .i_free      (pend_free),
      .i_hdr_id    (replay_pend),
      .i_rd        (1'b0),
      .i_rd_id     ('0),
      .o_rd_hdr    (),
      .o_rd_payload(),
      .o_free_count(pend_free_count)
  );

  hly_slice_fix #(
      .ENTRY_W(1)
  ) u_fix (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_push        (fix_push),
      .i_fix         (fix_in),
      .i_tag_row     ('0),
      .i_data        ('0),
      .o_valid       (fix_valid),
      .o_head        (fix_head),
      .o_head_tag_row(),
      .o_head_data   (),
      .i_take        (i_fix_take),
      .i_done        (fix_done),
      .o_hold_valid  (hold_valid),
      .o_hold_la     (hold_la),
      .o_free_count  (fix_free_count)
  );

  always_comb begin
    fill     = '0;
    fill.id  = i_fill_id;
    fill.err = i_fill_err;
  end

  // ==========================================================================
  // Issue stage
  // ==========================================================================

  // One op issues per cycle, a replay, fill or correction only when offered
  // and a stash write only while a waited one is present. No op issues
  // while an op of its line is in the interlock stages, and ops other than
  // corrections also wait while a correction of their line is queued, and
  // while the queue has no entry beyond those reserved by the ops in flight.
  assign new_la   = la_t'(i_new_line);
  assign stash_la = la_t'(i_stash_line);

  // Interlock stages
  always_comb begin
    for (int unsigned stage = 0; stage < LOCK; stage++) begin
      if (stage < STAGES) begin
        lock_valid[stage] = rec_r[stage].valid;
        lock_stash[stage] = rec_r[stage].kind == REC_STASH;
        lock_la[stage]    = rec_r[stage].la;
      end else begin
        lock_valid[stage] = tail_valid_r[stage-STAGES];
        lock_stash[stage] = tail_stash_r[stage-STAGES];
        lock_la[stage]    = tail_la_r[stage-STAGES];
      end
    end
  end

  always_comb begin
    issue_rec = '0;
    if (i_fix_take) begin
      issue_rec.valid = 1'b1;
      issue_rec.kind  = REC_FIX;
      issue_rec.la    = fix_head.la;
    end else if (i_scrub_take || i_walk_take) begin
      issue_rec.valid = 1'b1;
      issue_rec.kind  = i_walk_take ? REC_WALK : REC_SCRUB;
      issue_rec.la    = la_t'(i_visit_line);
    end else if (i_stash_take) begin
      issue_rec.valid = 1'b1;
      issue_rec.kind  = REC_STASH;
      issue_rec.la    = stash_la;
    end else if (i_fill_take) begin
      issue_rec.valid = 1'b1;
      issue_rec.kind  = REC_FILL;
      issue_rec.mshr  = fill_id;
      issue_rec.la    = mshr_la[fill_id];
    end else if (i_replay_take) begin
      issue_rec.valid = 1'b1;
      issue_rec.kind  = REC_REPLAY;
      issue_rec.mshr  = replay_id;
      issue_rec.pend  = replay_pend;
      issue_rec.la    = mshr_la[replay_id];
    end else if (i_new) begin
      issue_rec.valid = 1'b1;
      issue_rec.kind  = REC_NEW;
      issue_rec.la    = new_la;
    end

    issue_line_free = 1'b1;
    for (int unsigned stage = 0; stage < LOCK; stage++) begin
      if (lock_valid[stage] && lock_la[stage] == issue_rec.la) begin
        issue_line_free = 1'b0;
      end
    end
    issue_held = 1'b0;
    for (int unsigned idx = 0; idx < FIX_DEPTH; idx++) begin
      if (hold_valid[idx] && hold_la[idx] == issue_rec.la) begin
        issue_held = 1'b1;
      end
    end
  end

  // Entries promised to ops in flight, each of which may push at its write
  // stage
  always_comb begin
    fix_reserved = '0;
    for (int unsigned stage = 0; stage < STAGES; stage++) begin
      fix_reserved += RSV_W'(rec_r[stage].valid && rec_r[stage].kind != REC_FIX);
    end
    fix_room = RSV_W'(fix_free_count) > fix_reserved;

    fix_line_free = 1'b1;
    for (int unsigned stage = 0; stage < LOCK; stage++) begin
      if (lock_valid[stage] && lock_la[stage] == fix_head.la) begin
        fix_line_free = 1'b0;
      end
    end
    fix_ready = fix_valid && fix_line_free;
  end

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

`ifdef FORMAL
  always_comb begin
    assume (i_rst_n == started_r);
  end
`endif

  always_comb begin
    assume (32'(i_new) + 32'(i_replay_take) + 32'(i_fill_take) + 32'(i_fix_take) +
            32'(i_scrub_take) + 32'(i_walk_take) + 32'(i_stash_take) <= 1);
    assume (!i_stash_take || i_stash_wait);
    assume (!i_replay_take || replay_cand);
    assume (!i_fill_take || fill_cand);
    assume (!i_fix_take || fix_valid);
    assume (!issue_rec.valid || issue_line_free);
    assume (!issue_rec.valid || issue_rec.kind == REC_FIX || (!issue_held && fix_room));
  end

  // Stage records, with the MSHR search of stage 1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned stage = 0; stage < STAGES; stage++) begin
        rec_r[stage] <= '0;
      end
      tail_valid_r <= '0;
    end else begin
      rec_r[0] <= issue_rec;
      for (int unsigned stage = 1; stage < STAGES; stage++) begin
        rec_r[stage] <= rec_r[stage-1];
      end
      tail_valid_r[0] <= wr_rec.valid;
      tail_stash_r[0] <= wr_rec.kind == REC_STASH;
      tail_la_r[0]    <= wr_rec.la;
      for (int unsigned stage = 1; stage < TAIL; stage++) begin
        tail_valid_r[stage] <= tail_valid_r[stage-1];
        tail_stash_r[stage] <= tail_stash_r[stage-1];
        tail_la_r[stage]    <= tail_la_r[stage-1];
      end
      rec_r[1].hit    <= 1'b0;
      rec_r[1].hit_id <= '0;
      for (int unsigned idx = 0; idx < MSHRS; idx++) begin
        if (mshr_valid[idx] && mshr_la[idx] == rec_r[0].la) begin
          rec_r[1].hit    <= 1'b1;
          rec_r[1].hit_id <= mshr_id_t'(idx);
        end
      end
    end
  end

  always_comb begin
    busy = '0;
    for (int unsigned stage = 0; stage < STAGES; stage++) begin
      if (rec_r[stage].valid && (rec_r[stage].kind == REC_REPLAY || rec_r[stage].kind == REC_FILL)) begin
        busy[rec_r[stage].mshr] = 1'b1;
      end
    end
  end

  // Lines under interlock or hold, registered as the issue stage does, so
  // an op issued now or a hold pushed now is seen a cycle late. The entry
  // that retires now is left out, because a correction retires at the write
  // stage, where the later stages still cover its set.
  always_comb begin
    blocked_nxt = '0;
    for (int unsigned idx = 0; idx < MSHRS; idx++) begin
      for (int unsigned stage = 0; stage < LOCK - 1; stage++) begin
        if (lock_valid[stage] && lock_la[stage] == mshr_la[idx]) begin
          blocked_nxt[idx] = 1'b1;
        end
      end
      for (int unsigned idx_hold = 0; idx_hold < FIX_DEPTH; idx_hold++) begin
        if (hold_valid[idx_hold] && hold_la[idx_hold] == mshr_la[idx] &&
            !(fix_done && FIX_PTR_W'(idx_hold) == u_fix.rd_ptr_r)) begin
          blocked_nxt[idx] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blocked_r <= '0;
    end else begin
      blocked_r <= blocked_nxt;
    end
  end

  // ==========================================================================
  // Write stage
  // ==========================================================================

  // The outcome inputs stand for the tag, state and write-back buffer
  // lookups, so every outcome the decide stage can reach for an op is open.
  assign wr_rec = rec_r[STAGES-1];

  always_comb begin
    cmd = '0;
    park = 1'b0;
    cmd.id = wr_rec.mshr;
    cmd.pend = park_id;
    cmd.la = wr_rec.la;
    cmd.way = i_way;
    cmd.prim = i_prim;

    if (wr_rec.valid && wr_rec.kind == REC_NEW) begin
      if (wr_rec.hit) begin
        cmd.park = 1'b1;
        cmd.id   = wr_rec.hit_id;
        park     = 1'b1;
      end else if (i_outcome == OUT_READ) begin
        cmd.alloc      = 1'b1;
        cmd.arm        = 1'b1;
        cmd.prim_valid = 1'b1;
        cmd.install    = i_install;
        cmd.ovl        = i_ovl;
        cmd.ovl_id     = park_id;
        park           = i_ovl;
      end else if (i_outcome == OUT_WRITE) begin
        cmd.alloc   = 1'b1;
        cmd.arm     = 1'b1;
        cmd.install = 1'b1;
        cmd.park    = 1'b1;
        park        = 1'b1;
      end
      if (cmd.alloc) begin
        cmd.id = i_host ? free_host_id : free_gen_id;
      end
    end

    if (wr_rec.valid && wr_rec.kind == REC_REPLAY) begin
      cmd.ovl_id = wr_rec.pend;
      if (i_outcome == OUT_READ) begin
        cmd.arm        = 1'b1;
        cmd.pop        = 1'b1;
        cmd.prim_valid = 1'b1;
        cmd.install    = i_install;
        cmd.ovl        = i_ovl;
        cmd.keep       = i_ovl;
        cmd.stop_fill  = 1'b1;
      end else if (i_outcome == OUT_WRITE) begin
        cmd.arm       = 1'b1;
        cmd.install   = 1'b1;
        cmd.stop_fill = 1'b1;
      end else begin
        cmd.pop       = 1'b1;
        cmd.stop_fill = i_stop_fill;
      end
    end

    if (wr_rec.valid && wr_rec.kind == REC_FILL) begin
      cmd.fill_done = 1'b1;
      cmd.install   = i_install;
    end

    // A stash write takes no MSHR, so it installs or parks
    if (wr_rec.valid && wr_rec.kind == REC_STASH && wr_rec.hit) begin
      cmd.park = 1'b1;
      cmd.id   = wr_rec.hit_id;
      park     = 1'b1;
    end
  end

  // A correction leaves the queue at its write stage, and every other op may
  // push one there
  always_comb begin
    fix_done    = wr_rec.valid && wr_rec.kind == REC_FIX;
    fix_push    = wr_rec.valid && wr_rec.kind != REC_FIX && i_push;
    fix_in      = '0;
    fix_in.la   = wr_rec.la;
    fix_in.data_fix = 1'b1;
  end

  always_comb begin
    pend_free = '0;
    if (wr_rec.valid && cmd.pop && !cmd.keep) begin
      pend_free[wr_rec.pend] = 1'b1;
    end
    if (ovl_free) begin
      pend_free[ovl_free_id] = 1'b1;
    end
  end

  // Every MSHR and pending entry was reserved at issue
  always_comb begin
    if (cmd.alloc) begin
      assume (!mshr_valid[cmd.id]);
    end
    if (park) begin
      assume (pend_free_count != '0);
    end
  end

  // ==========================================================================
  // Memory
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      if (mem_rd_valid && i_mem_rd_ready) begin
        outstanding_r[mem_rd.id] <= 1'b1;
      end
      if (i_fill_valid) begin
        outstanding_r[i_fill_id] <= 1'b0;
      end
    end
  end

  always_comb begin
    if (i_fill_valid) begin
      assume (outstanding_r[i_fill_id]);
    end
  end

  // ==========================================================================
  // Reference lists
  // ==========================================================================

  // Every park takes the next ticket of its MSHR, every pop retires the
  // oldest ticket, and a replay must name the entry of the oldest ticket.
  always_comb begin
    for (int unsigned idx = 0; idx < MSHRS; idx++) begin
      count[idx] = next_ticket_r[idx] - head_ticket_r[idx];
    end
    parked_nxt = parked_r;
    if (wr_rec.valid && wr_rec.kind == REC_REPLAY && cmd.pop) begin
      parked_nxt[wr_rec.pend] = 1'b0;
    end
    if (cmd.park) begin
      parked_nxt[park_id] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parked_r <= '0;
      for (int unsigned idx = 0; idx < MSHRS; idx++) begin
        next_ticket_r[idx] <= '0;
        head_ticket_r[idx] <= '0;
      end
    end else begin
      parked_r <= parked_nxt;
      if (wr_rec.valid && wr_rec.kind == REC_REPLAY && cmd.pop) begin
        head_ticket_r[cmd.id] <= head_ticket_r[cmd.id] + 1'b1;
      end
      if (cmd.park) begin
        next_ticket_r[cmd.id] <= next_ticket_r[cmd.id] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd.park) begin
      owner_r[park_id]  <= cmd.id;
      ticket_r[park_id] <= next_ticket_r[cmd.id];
    end
  end

  // ==========================================================================
  // Service progress
  // ==========================================================================

  // The issue priority of the slice is assumed. Port slots, response slots
  // and write-back entries are taken to be free, so the write-back claims
  // never rise.
  localparam int unsigned WAIT_W = 6;
  localparam int unsigned GAP_W = $clog2(GAP + 1);

  logic [WAIT_W-1:0] wait_r           [MSHRS];
  mshr_vec_t         waiting;
  logic              mshr_offer;
  logic              fill_line_free;
  logic              fill_held;
  logic              fill_ok;
  logic              replay_line_free;
  logic              replay_held;
  logic              replay_ok;
  logic              stash_line_free;
  logic              stash_held;
  logic              stash_ok;
  logic              waited_ok;
  logic              owed_r;
  logic              owed_nxt;
  logic [ GAP_W-1:0] gap_r            [LINES];

  always_comb begin
    fill_line_free   = 1'b1;
    replay_line_free = 1'b1;
    stash_line_free  = 1'b1;
    for (int unsigned stage = 0; stage < LOCK; stage++) begin
      if (lock_valid[stage] && lock_la[stage] == mshr_la[fill_id]) begin
        fill_line_free = 1'b0;
      end
      if (lock_valid[stage] && lock_la[stage] == mshr_la[replay_id]) begin
        replay_line_free = 1'b0;
      end
      if (lock_valid[stage] && lock_la[stage] == stash_la) begin
        stash_line_free = 1'b0;
      end
    end
    fill_held   = 1'b0;
    replay_held = 1'b0;
    stash_held  = 1'b0;
    for (int unsigned idx = 0; idx < FIX_DEPTH; idx++) begin
      if (hold_valid[idx] && hold_la[idx] == mshr_la[fill_id]) begin
        fill_held = 1'b1;
      end
      if (hold_valid[idx] && hold_la[idx] == mshr_la[replay_id]) begin
        replay_held = 1'b1;
      end
      if (hold_valid[idx] && hold_la[idx] == stash_la) begin
        stash_held = 1'b1;
      end
    end
    fill_ok    = fill_cand && fill_line_free && !fill_held && fix_room;
    replay_ok  = replay_cand && replay_line_free && !replay_held && fix_room;
    stash_ok   = i_stash_wait && stash_line_free && !stash_held && fix_room;
    mshr_offer = fill_cand || replay_cand;

    // A waited stash op passes an offer unless a fill or replay is owed
    waited_ok = stash_ok && !(owed_r && mshr_offer);
  end

  // Owed fill or replay, paid by any fill or replay
  assign owed_nxt = (i_stash_take && mshr_offer) || (owed_r && !i_fill_take && !i_replay_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= 1'b0;
    end else begin
      owed_r <= owed_nxt;
    end
  end

  // Stash traffic, at most one waited stash op per line in GAP cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned line = 0; line < LINES; line++) begin
        gap_r[line] <= '0;
      end
    end else begin
      for (int unsigned line = 0; line < LINES; line++) begin
        if (i_stash_take && 32'(i_stash_line) == line) begin
          gap_r[line] <= GAP_W'(GAP - 1);
        end else if (gap_r[line] != '0) begin
          gap_r[line] <= gap_r[line] - 1'b1;
        end
      end
    end
  end

  // Issue order
`ifdef PROGRESS
  always_comb begin
`ifdef QUIET
    assume (!i_push && !i_scrub_take && !i_walk_take);
`endif
`ifdef SHARE
    assume (!i_stash_wait || gap_r[i_stash_line] == '0);
`else
    assume (!i_stash_wait);
`endif
    if (fix_ready) begin
      assume (i_fix_take);
    end else if (waited_ok) begin
      assume (i_stash_take);
    end else if (fill_ok) begin
      assume (i_fill_take);
    end else if (replay_ok) begin
      assume (i_replay_take);
    end else begin
      assume (!i_fill_take && !i_replay_take && !i_stash_take);
    end
    if (i_new || i_scrub_take || i_walk_take) begin
      assume (!fix_ready && !mshr_offer);
    end
  end
`else
  // Stash writes take the write-stage paths of new requests, which the order
  // tasks cover already
  always_comb begin
    assume (!i_stash_take);
  end
`endif

  // An entry waits while its fill or the head of its list is ready for
  // issue and none of its ops is in flight, whatever its line is doing
  always_comb begin
    for (int unsigned idx = 0; idx < MSHRS; idx++) begin
      waiting[idx] = mshr_valid[idx] && !busy[idx] && (u_mshr.state_r[idx] == MS_FILLED ||
          (u_mshr.state_r[idx] == MS_REPLAY && u_mshr.listed_r[idx]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned idx = 0; idx < MSHRS; idx++) begin
        wait_r[idx] <= '0;
      end
    end else begin
      for (int unsigned idx = 0; idx < MSHRS; idx++) begin
        if (!waiting[idx] || (i_replay_take && 32'(replay_id) == idx) ||
            (i_fill_take && 32'(fill_id) == idx)) begin
          wait_r[idx] <= '0;
        end else if (wait_r[idx] != '1) begin
          wait_r[idx] <= wait_r[idx] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  logic                    check_replay_order;
  logic                    check_pop_order;
  logic                    check_one_per_line;
  logic                    check_retire_empty;
  logic                    check_kept;
  logic                    check_free_unparked;
  logic                    check_no_leak;
  logic                    check_search;
  logic                    check_lists;
  logic                    check_links;
  logic                    check_tickets;
  logic                    check_stages;
  logic                    check_overlays;
  logic                    check_fix_room;
  logic                    check_fix_stages;
  logic                    check_fix_queue;
  logic                    check_parked;
  logic                    fix_in_flight;
  logic [FIX_W-1:0]        fix_count;

  logic [PEND_ENTRIES-1:0] held;

  // Replay and pop order
  always_comb begin
    check_replay_order = !i_replay_take || (parked_r[replay_pend] &&
        owner_r[replay_pend] == replay_id && ticket_r[replay_pend] == head_ticket_r[replay_id]);
    check_pop_order = !(wr_rec.valid && wr_rec.kind == REC_REPLAY && cmd.pop) ||
        (parked_r[wr_rec.pend] && owner_r[wr_rec.pend] == wr_rec.mshr &&
         ticket_r[wr_rec.pend] == head_ticket_r[wr_rec.mshr]);
  end

  // One live MSHR per line, and no list outlives its MSHR
  always_comb begin
    check_one_per_line = 1'b1;
    check_retire_empty = 1'b1;
    for (int unsigned a = 0; a < MSHRS; a++) begin
      for (int unsigned b = a + 1; b < MSHRS; b++) begin
        if (mshr_valid[a] && mshr_valid[b] && mshr_la[a] == mshr_la[b]) begin
          check_one_per_line = 1'b0;
        end
      end
      if (!mshr_valid[a] && count[a] != '0) begin
        check_retire_empty = 1'b0;
      end
    end
  end

  // Parked entries stay in the buffer, only retired or overlay entries are
  // freed, and every held entry is parked or an overlay
  always_comb begin
    check_kept          = 1'b1;
    check_free_unparked = 1'b1;
    check_no_leak       = 1'b1;
    held                = parked_r;
    for (int unsigned idx = 0; idx < MSHRS; idx++) begin
      if (mshr_valid[idx] && mshr_ovl[idx]) begin
        held[mshr_ovl_id[idx]] = 1'b1;
      end
    end
    for (int unsigned p = 0; p < PEND_ENTRIES; p++) begin
      if (parked_r[p] && !u_pend.valid_r[p]) begin
        check_kept = 1'b0;
      end
      if (pend_free[p] && parked_nxt[p]) begin
        check_free_unparked = 1'b0;
      end
      if (u_pend.valid_r[p] && !held[p]) begin
        check_no_leak = 1'b0;
      end
    end
  end

  // Search results taken in stage 1 still hold in the write stage
  always_comb begin
    check_search = 1'b1;
    for (int unsigned stage = 1; stage < STAGES; stage++) begin
      if (rec_r[stage].valid &&
          (rec_r[stage].kind == REC_NEW || rec_r[stage].kind == REC_STASH)) begin
        for (int unsigned idx = 0; idx < MSHRS; idx++) begin
          if ((mshr_valid[idx] && mshr_la[idx] == rec_r[stage].la) !=
              (rec_r[stage].hit && 32'(rec_r[stage].hit_id) == idx)) begin
            check_search = 1'b0;
          end
        end
      end
    end
  end

  // List registers against the reference, which make the checks inductive
  always_comb begin
    check_lists   = 1'b1;
    check_links   = 1'b1;
    check_tickets = 1'b1;
    for (int unsigned idx = 0; idx < MSHRS; idx++) begin
      if (u_mshr.listed_r[idx] != (count[idx] != '0) || count[idx] > ticket_t'(PEND_ENTRIES)) begin
        check_lists = 1'b0;
      end
      if (u_mshr.listed_r[idx] && (!mshr_valid[idx] ||
          !parked_r[u_mshr.head_r[idx]] || owner_r[u_mshr.head_r[idx]] != mshr_id_t'(idx) ||
          ticket_r[u_mshr.head_r[idx]] != head_ticket_r[idx] ||
          !parked_r[u_mshr.tail_r[idx]] || owner_r[u_mshr.tail_r[idx]] != mshr_id_t'(idx) ||
          ticket_r[u_mshr.tail_r[idx]] != next_ticket_r[idx] - 1'b1)) begin
        check_lists = 1'b0;
      end
      if (mshr_valid[idx] && u_mshr.state_r[idx] == MS_REPLAY && !u_mshr.listed_r[idx]) begin
        check_lists = 1'b0;
      end
    end
    for (int unsigned p = 0; p < PEND_ENTRIES; p++) begin
      if (parked_r[p]) begin
        if (!mshr_valid[owner_r[p]] ||
            ticket_r[p] - head_ticket_r[owner_r[p]] >= count[owner_r[p]]) begin
          check_tickets = 1'b0;
        end
        if (ticket_r[p] != next_ticket_r[owner_r[p]] - 1'b1 &&
            (!parked_r[u_mshr.next_r[p]] || owner_r[u_mshr.next_r[p]] != owner_r[p] ||
             ticket_r[u_mshr.next_r[p]] != ticket_r[p] + 1'b1)) begin
          check_links = 1'b0;
        end
      end
      for (int unsigned q = p + 1; q < PEND_ENTRIES; q++) begin
        if (parked_r[p] && parked_r[q] && owner_r[p] == owner_r[q] && ticket_r[p] == ticket_r[q]) begin
          check_tickets = 1'b0;
        end
      end
    end
  end

  // Ops in flight against the MSHRs
  always_comb begin
    check_stages = 1'b1;
    for (int unsigned stage = 0; stage < STAGES; stage++) begin
      if (rec_r[stage].valid && rec_r[stage].kind == REC_REPLAY &&
          (!mshr_valid[rec_r[stage].mshr] || u_mshr.state_r[rec_r[stage].mshr] != MS_REPLAY ||
           u_mshr.head_r[rec_r[stage].mshr] != rec_r[stage].pend ||
           mshr_la[rec_r[stage].mshr] != rec_r[stage].la)) begin
        check_stages = 1'b0;
      end
      if (rec_r[stage].valid && rec_r[stage].kind == REC_FILL &&
          (!mshr_valid[rec_r[stage].mshr] || u_mshr.state_r[rec_r[stage].mshr] != MS_FILLED ||
           mshr_la[rec_r[stage].mshr] != rec_r[stage].la)) begin
        check_stages = 1'b0;
      end
      for (int unsigned later = stage + 1; later < STAGES; later++) begin
        if (rec_r[stage].valid && rec_r[later].valid && rec_r[stage].la == rec_r[later].la) begin
          check_stages = 1'b0;
        end
      end
    end
    for (int unsigned idx = 0; idx < MSHRS; idx++) begin
      if (outstanding_r[idx] && (!mshr_valid[idx] || u_mshr.state_r[idx] != MS_WAIT)) begin
        check_stages = 1'b0;
      end
    end
    if (u_mshr.rd_valid_r && (!mshr_valid[mem_rd.id] || u_mshr.state_r[mem_rd.id] != MS_WAIT ||
                              outstanding_r[mem_rd.id])) begin
      check_stages = 1'b0;
    end
  end

  // Overlay entries are live, unparked and owned once
  always_comb begin
    check_overlays = 1'b1;
    for (int unsigned a = 0; a < MSHRS; a++) begin
      if (mshr_valid[a] && mshr_ovl[a] &&
          (!u_pend.valid_r[mshr_ovl_id[a]] || parked_r[mshr_ovl_id[a]])) begin
        check_overlays = 1'b0;
      end
      if (!mshr_valid[a] && mshr_ovl[a]) begin
        check_overlays = 1'b0;
      end
      for (int unsigned b = a + 1; b < MSHRS; b++) begin
        if (mshr_ovl[a] && mshr_ovl[b] && mshr_ovl_id[a] == mshr_ovl_id[b]) begin
          check_overlays = 1'b0;
        end
      end
    end
  end

  // Every op in flight holds a free queue entry, and one correction at most
  // is in flight, the queue's head
  always_comb begin
    check_fix_room   = RSV_W'(fix_free_count) >= fix_reserved;
    check_fix_stages = 1'b1;
    for (int unsigned stage = 0; stage < STAGES; stage++) begin
      if (rec_r[stage].valid && rec_r[stage].kind == REC_FIX &&
          (!u_fix.issued_r || !u_fix.valid_r[u_fix.rd_ptr_r] || rec_r[stage].la != fix_head.la)) begin
        check_fix_stages = 1'b0;
      end
      for (int unsigned later = stage + 1; later < STAGES; later++) begin
        if (rec_r[stage].valid && rec_r[stage].kind == REC_FIX && rec_r[later].valid &&
            rec_r[later].kind == REC_FIX) begin
          check_fix_stages = 1'b0;
        end
      end
    end
    fix_in_flight = 1'b0;
    for (int unsigned stage = 0; stage < STAGES; stage++) begin
      if (rec_r[stage].valid && rec_r[stage].kind == REC_FIX) begin
        fix_in_flight = 1'b1;
      end
    end
    if (u_fix.issued_r != fix_in_flight) begin
      check_fix_stages = 1'b0;
    end
  end

  // Queue entries run from the read pointer, and the pointers agree with
  // them
  logic [FIX_PTR_W-1:0] fix_offset;

  always_comb begin
    check_fix_queue = 1'b1;
    fix_count       = '0;
    for (int unsigned idx = 0; idx < FIX_DEPTH; idx++) begin
      fix_count += FIX_W'(u_fix.valid_r[idx]);
    end
    for (int unsigned idx = 0; idx < FIX_DEPTH; idx++) begin
      fix_offset = FIX_PTR_W'(idx) - u_fix.rd_ptr_r;
      if (u_fix.valid_r[idx] != (FIX_W'(fix_offset) < fix_count)) begin
        check_fix_queue = 1'b0;
      end
    end
    if (FIX_PTR_W'(u_fix.wr_ptr_r - u_fix.rd_ptr_r) != FIX_PTR_W'(fix_count)) begin
      check_fix_queue = 1'b0;
    end
    if (u_fix.issued_r && !u_fix.valid_r[u_fix.rd_ptr_r]) begin
      check_fix_queue = 1'b0;
    end
  end

  // Without pushes and visits the queue stays empty, and only requests,
  // replays and fills are in flight
  logic check_quiet;

  always_comb begin
    check_quiet = (u_fix.valid_r == '0) && !u_fix.issued_r;
    for (int unsigned stage = 0; stage < STAGES; stage++) begin
      if (rec_r[stage].valid && rec_r[stage].kind != REC_NEW && rec_r[stage].kind != REC_REPLAY &&
          rec_r[stage].kind != REC_FILL && rec_r[stage].kind != REC_STASH) begin
        check_quiet = 1'b0;
      end
    end
  end

  // Interlock stages hold distinct lines of the task, and each gap count is
  // the age of the last waited stash op of its line
  logic check_lock;

  always_comb begin
    check_lock = 1'b1;
    for (int unsigned idx = 0; idx < MSHRS; idx++) begin
      if (mshr_valid[idx] && mshr_la[idx] >= la_t'(LINES)) begin
        check_lock = 1'b0;
      end
    end
    for (int unsigned idx = 0; idx < FIX_DEPTH; idx++) begin
      if (hold_valid[idx] && hold_la[idx] >= la_t'(LINES)) begin
        check_lock = 1'b0;
      end
    end
    for (int unsigned stage = 0; stage < LOCK; stage++) begin
      if (lock_valid[stage] && lock_la[stage] >= la_t'(LINES)) begin
        check_lock = 1'b0;
      end
      for (int unsigned later = stage + 1; later < LOCK; later++) begin
        if (lock_valid[stage] && lock_valid[later] && lock_la[stage] == lock_la[later]) begin
          check_lock = 1'b0;
        end
      end
    end
    for (int unsigned line = 0; line < LINES; line++) begin
      for (int unsigned stage = 0; stage < LOCK; stage++) begin
        if (lock_valid[stage] && lock_stash[stage] && lock_la[stage] == la_t'(line) &&
            stage + 1 < GAP && 32'(gap_r[line]) != GAP - 1 - stage) begin
          check_lock = 1'b0;
        end
        if (gap_r[line] != '0 && 32'(gap_r[line]) == GAP - 1 - stage &&
            !(lock_valid[stage] && lock_stash[stage] && lock_la[stage] == la_t'(line))) begin
          check_lock = 1'b0;
        end
      end
      if (32'(gap_r[line]) >= GAP) begin
        check_lock = 1'b0;
      end
    end
  end

  // Waiting fills and replays are taken within the bound
  logic check_progress;

  always_comb begin
    check_progress = 1'b1;
    for (int unsigned idx = 0; idx < MSHRS; idx++) begin
      if (32'(wait_r[idx]) > SERVE_BOUND) begin
        check_progress = 1'b0;
      end
    end
  end

  // The MSHR's own record of parked entries, kept for the read hold
  always_comb begin
    check_parked = 1'b1;
    for (int unsigned p = 0; p < PEND_ENTRIES; p++) begin
      if (u_mshr.parked_r[p] != parked_r[p] ||
          (parked_r[p] && u_mshr.owner_r[p] != owner_r[p])) begin
        check_parked = 1'b0;
      end
    end
  end

  // Immediate forms for the proof
  always_comb begin
    if (i_rst_n) begin
`ifdef PROGRESS
      assert (check_progress);
`endif
`ifdef SHARE
      assert (check_lock);
`endif
`ifdef QUIET
      assert (check_quiet);
`endif
`ifndef STORM
      assert (check_replay_order);
      assert (check_pop_order);
      assert (check_one_per_line);
      assert (check_retire_empty);
      assert (check_kept);
      assert (check_free_unparked);
      assert (check_no_leak);
      assert (check_search);
      assert (check_lists);
      assert (check_links);
      assert (check_tickets);
      assert (check_stages);
      assert (check_overlays);
      assert (check_fix_room);
      assert (check_fix_stages);
      assert (check_fix_queue);
      assert (check_parked);
`endif
    end
  end

  // ==========================================================================
  // Reach
  // ==========================================================================

  // A replay after a pop of the same list, a re-arm by a replay, an overlay
  // kept from a popped head, and every MSHR and pending entry taken
  mshr_vec_t popped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      popped_r <= '0;
    end else begin
      if (wr_rec.valid && wr_rec.kind == REC_REPLAY && cmd.pop) begin
        popped_r[cmd.id] <= 1'b1;
      end
      if (cmd.alloc) begin
        popped_r[cmd.id] <= 1'b0;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      cover (i_replay_take && popped_r[replay_id]);
      cover (wr_rec.valid && wr_rec.kind == REC_REPLAY && cmd.arm && !cmd.pop);
      cover (cmd.keep && count[cmd.id] >= 2);
      cover (cmd.park && count[cmd.id] != 0);
      cover (pend_free_count == '0);
      cover (mshr_valid == '1);
    end
  end
`endif

`ifndef FORMAL
  a_replay_in_park_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_replay_order);

  a_pop_in_park_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_pop_order);

  a_one_mshr_per_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_one_per_line);

  a_retire_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_retire_empty);

  a_parked_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_kept);

  a_free_unparked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_free_unparked);

  a_no_leak :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_no_leak);

  a_search_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_search);

  a_lists_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_lists);

  a_links_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_links);

  a_tickets_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_tickets);

  a_stages_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_stages);

  a_overlays_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_overlays);

  a_fix_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_fix_room);

  a_fix_stages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_fix_stages);

  a_fix_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_fix_queue);

`ifdef QUIET
  a_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_quiet);
`endif

`ifdef PROGRESS
  a_service_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_progress);
`endif

`ifdef SHARE
  a_lock_stages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_lock);
`endif
`endif

endmodule
