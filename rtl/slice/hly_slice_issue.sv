// ============================================================================
// hly_slice_issue.sv : issue arbitration, set interlock, reservations
// ============================================================================

module hly_slice_issue
  import hly_pkg::*;
  import hly_slice_pipe_pkg::*;
#(
    parameter int unsigned SLICES = 8,
    parameter int unsigned SETS   = 512
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_enable,
    input  age_t                                  i_age_limit,
    input  window_vec_t                           i_host_valid,
    input  window_cmd_t                           i_host_cmd       [WINDOW_ENTRIES],
    input  window_vec_t                           i_host_aged,
    input  window_vec_t                           i_host_same_set,
    output window_vec_t                           o_host_pick,
    input  payload_t                              i_host_payload,
    output window_vec_t                           o_host_take,
    input  window_vec_t                           i_stash_valid,
    input  window_cmd_t                           i_stash_cmd      [WINDOW_ENTRIES],
    input  window_vec_t                           i_stash_aged,
    input  window_vec_t                           i_stash_waited,
    input  window_vec_t                           i_stash_same_set,
    output window_vec_t                           o_stash_pick,
    input  payload_t                              i_stash_payload,
    output window_vec_t                           o_stash_take,
    input  logic                                  i_fix_valid,
    input  la_t                                   i_fix_la,
    input  way_t                                  i_fix_way,
    input  logic                                  i_fix_tag,
    input  logic                                  i_fix_data,
    output logic                                  o_fix_take,
    input  logic        [          FIX_DEPTH-1:0] i_hold_valid,
    input  la_t                                   i_hold_la        [     FIX_DEPTH],
    input  logic        [              FIX_W-1:0] i_free_fix,
    input  logic                                  i_fill_cand,
    input  mshr_id_t                              i_fill_id,
    output logic                                  o_fill_take,
    input  logic                                  i_replay_cand,
    input  mshr_id_t                              i_replay_id,
    input  pend_id_t                              i_replay_pend,
    input  req_hdr_t                              i_replay_hdr,
    output logic                                  o_replay_take,
    input  logic                                  i_scrub_valid,
    input  logic                                  i_scrub_aged,
    input  logic        [       $clog2(SETS)-1:0] i_scrub_set,
    input  way_t                                  i_scrub_way,
    output logic                                  o_scrub_take,
    input  logic                                  i_walk_valid,
    input  logic                                  i_walk_aged,
    input  logic        [       $clog2(SETS)-1:0] i_walk_set,
    input  walk_slot_t                            i_walk_slot,
    input  logic                                  i_walk_wb,
    output logic                                  o_walk_take,
    input  la_t                                   i_mshr_la        [         MSHRS],
    input  mshr_vec_t                             i_mshr_install,
    input  mshr_vec_t                             i_mshr_prim_valid,
    input  req_hdr_t                              i_mshr_prim      [         MSHRS],
    input  mshr_vec_t                             i_mshr_ovl,
    input  pend_id_t                              i_mshr_ovl_id    [         MSHRS],
    output logic                                  o_pend_rd,
    output pend_id_t                              o_pend_rd_id,
    input  logic        [               MSHR_W:0] i_free_gen,
    input  logic        [               MSHR_W:0] i_free_host,
    input  logic        [               PEND_W:0] i_free_pend,
    input  logic        [                WBB_W:0] i_free_wbb,
    input  logic        [$clog2(RSP_DEPTH+1)-1:0] i_rsp_count,
    output op_t                                   o_op,
    output payload_t                              o_payload,
    output mshr_vec_t                             o_mshr_busy,
    output mshr_vec_t                             o_mshr_blocked
);

  localparam int unsigned SB = $clog2(SLICES);
  localparam int unsigned XB = $clog2(SETS);
  localparam int unsigned CNT_W = 6;

  typedef logic [XB-1:0] set_t;
  typedef logic [CNT_W-1:0] cnt_t;

  // Per-stage record of issued ops
  typedef struct packed {
    logic     valid;
    set_t     set;
    logic     mshr_op;
    mshr_id_t mshr;
    logic     rsv_gen;
    logic     rsv_host;
    logic     rsv_pend;
    logic     rsv_wbb;
    logic     rsv_rsp;
    logic     rsv_fix;
  } track_t;

  track_t            track_r         [1:ST_LAST];
  track_t            track_nxt;
  logic        [4:1] tag_busy_r;
  logic        [4:1] tag_busy_nxt;
  logic        [7:4] data_busy_r;
  logic        [7:4] data_busy_nxt;

  cnt_t              rsv_gen;
  cnt_t              rsv_host;
  cnt_t              rsv_pend;
  cnt_t              rsv_wbb;
  cnt_t              rsv_rsp;
  cnt_t              rsv_fix;
  logic              gen_ok;
  logic              host_pool_ok;
  logic              pend_ok;
  logic              wbb_ok;
  logic              rsp_ok;
  logic              fix_room;

  op_t               fix_op;
  op_t               fill_op;
  op_t               replay_op;
  op_t               host_op;
  op_t               stash_op;
  window_vec_t       host_elig;
  window_vec_t       stash_elig;
  logic              host_iso;
  logic              stash_iso;
  logic              fix_ok;
  logic              scrub_ok;
  op_t               scrub_op;
  logic              walk_ok;
  op_t               walk_op;
  logic              fill_ok;
  logic              replay_ok;
  logic              mshr_offer;
  logic              host_ok;
  logic              stash_ok;
  logic        [1:0] new_req;
  logic        [1:0] new_iso;
  logic        [1:0] new_gnt;
  logic              new_idx;
  logic              new_take;
  op_t               issue_op;
  logic              use_gen;
  logic              use_host;
  logic              req_take;

  logic              stash_waited;
  logic              waited_ok;
  logic              waited_take;
  logic              owed_r;
  logic              owed_nxt;
  logic              claim_r;
  logic              claim_nxt;
  logic              claim_wait;
  logic              claim_served;
  logic              host_claim_r;
  logic              host_claim_nxt;
  logic              host_claim_wait;

  // ==========================================================================
  // Reservations held by ops in flight
  // ==========================================================================

  always_comb begin
    rsv_gen  = '0;
    rsv_host = '0;
    rsv_pend = '0;
    rsv_wbb  = '0;
    rsv_rsp  = '0;
    rsv_fix  = '0;
    for (int unsigned stage = 1; stage <= ST_WRITE; stage++) begin
      rsv_gen += cnt_t'(track_r[stage].valid && track_r[stage].rsv_gen);
      rsv_host += cnt_t'(track_r[stage].valid && track_r[stage].rsv_host);
      rsv_pend += cnt_t'(track_r[stage].valid && track_r[stage].rsv_pend);
    end
    for (int unsigned stage = 1; stage <= ST_RSP; stage++) begin
      rsv_wbb += cnt_t'(track_r[stage].valid && track_r[stage].rsv_wbb);
      rsv_rsp += cnt_t'(track_r[stage].valid && track_r[stage].rsv_rsp);
      rsv_fix += cnt_t'(track_r[stage].valid && track_r[stage].rsv_fix);
    end
  end

  assign gen_ok       = cnt_t'(i_free_gen) > rsv_gen;
  assign host_pool_ok = cnt_t'(i_free_host) > rsv_host;
  assign pend_ok      = cnt_t'(i_free_pend) > rsv_pend;
  assign wbb_ok       = cnt_t'(i_free_wbb) > rsv_wbb;
  assign rsp_ok       = cnt_t'(RSP_DEPTH) > cnt_t'(i_rsp_count) + rsv_rsp;

  // Every op but a correction may push one correction in its response stage,
  // so it takes a free queue entry at issue and none is ever dropped
  assign fix_room     = cnt_t'(i_free_fix) > rsv_fix;

  // ==========================================================================
  // Candidate ops
  // ==========================================================================

  function automatic window_vec_t oldest(window_vec_t entries);
    return entries & (~entries + window_vec_t'(1));
  endfunction

  // Lookup of a window entry
  function automatic op_t lookup_op(window_cmd_t cmd, logic stash);
    op_t op;
    op            = '0;
    op.valid      = 1'b1;
    op.kind       = KIND_LOOKUP;
    op.stash      = stash;
    op.la         = cmd.la;
    op.hdr        = cmd.hdr;
    op.tag_rd     = 1'b1;
    op.data_early = 1'b1;
    op.data_late  = is_write_op(cmd.hdr.op);
    op.tag_wr     = (cmd.hdr.op == OP_WRITE) && cmd.hdr.full;
    op.rsv_rsp    = 1'b1;
    op.rsv_pend   = 1'b1;
    op.rsv_mshr   = is_read_op(cmd.hdr.op) || (cmd.hdr.op == OP_WRITE && !cmd.hdr.full);
    op.host_pool  = !stash && is_read_op(cmd.hdr.op);
    op.rsv_wbb    = is_write_op(cmd.hdr.op);
    return op;
  endfunction

  always_comb begin
    replay_op = '0;
    replay_op.valid = 1'b1;
    replay_op.kind = KIND_LOOKUP;
    replay_op.replay = 1'b1;
    replay_op.mshr = i_replay_id;
    replay_op.pend = i_replay_pend;
    replay_op.la = i_mshr_la[i_replay_id];
    replay_op.hdr = i_replay_hdr;
    replay_op.tag_rd = 1'b1;
    replay_op.data_early = 1'b1;
    replay_op.data_late = is_write_op(i_replay_hdr.op);
    replay_op.tag_wr = (i_replay_hdr.op == OP_WRITE) && i_replay_hdr.full;
    replay_op.rsv_rsp = 1'b1;
    replay_op.rsv_wbb = is_write_op(i_replay_hdr.op);
    replay_op.ovl = is_read_op(i_replay_hdr.op) && i_mshr_ovl[i_replay_id];

    fill_op = '0;
    fill_op.valid = 1'b1;
    fill_op.kind = KIND_FILL;
    fill_op.mshr = i_fill_id;
    fill_op.la = i_mshr_la[i_fill_id];
    fill_op.hdr = i_mshr_prim[i_fill_id];
    fill_op.tag_rd = 1'b1;
    fill_op.tag_wr = i_mshr_install[i_fill_id];
    fill_op.data_early = i_mshr_install[i_fill_id];
    fill_op.data_late = i_mshr_install[i_fill_id];
    fill_op.rsv_wbb = i_mshr_install[i_fill_id];
    fill_op.rsv_rsp = i_mshr_prim_valid[i_fill_id];
    fill_op.ovl = i_mshr_ovl[i_fill_id];

    fix_op = '0;
    fix_op.valid = 1'b1;
    fix_op.kind = KIND_FIX;
    fix_op.la = i_fix_la;
    fix_op.way = i_fix_way;
    fix_op.tag_wr = i_fix_tag;
    fix_op.data_early = i_fix_data;

    scrub_op = '0;
    scrub_op.valid = 1'b1;
    scrub_op.kind = KIND_SCRUB;
    scrub_op.la = la_t'(i_scrub_set) << SB;
    scrub_op.way = i_scrub_way;
    scrub_op.tag_rd = 1'b1;
    scrub_op.data_early = 1'b1;

    // Maintenance visit
    walk_op = '0;
    walk_op.valid = 1'b1;
    walk_op.kind = KIND_WALK;
    walk_op.la = la_t'(i_walk_set) << SB;
    walk_op.walk_slot = i_walk_slot;
    walk_op.tag_rd = 1'b1;
    walk_op.data_early = 1'b1;
    walk_op.rsv_wbb = i_walk_wb;
  end

  // ==========================================================================
  // Admission checks
  // ==========================================================================

  // Candidates, each window entry one of them
  localparam int unsigned CANDS = 5 + 2 * WINDOW_ENTRIES;
  localparam int unsigned C_FIX = 0;
  localparam int unsigned C_FILL = 1;
  localparam int unsigned C_REPL = 2;
  localparam int unsigned C_SCRUB = 3;
  localparam int unsigned C_WALK = 4;
  localparam int unsigned C_HOST = 5;
  localparam int unsigned C_STASH = C_HOST + WINDOW_ENTRIES;

  op_t              cand          [CANDS];
  logic [CANDS-1:0] cand_valid;
  logic [CANDS-1:0] cand_ok;
  set_t             cand_set;
  logic             cand_busy;
  logic [CANDS-1:0] cand_set_busy;
  logic [CANDS-1:0] cand_slots;
  logic [CANDS-1:0] cand_res;

  always_comb begin
    cand[C_FIX]   = fix_op;
    cand[C_FILL]  = fill_op;
    cand[C_REPL]  = replay_op;
    cand[C_SCRUB] = scrub_op;
    cand[C_WALK]  = walk_op;
    for (int unsigned entry = 0; entry < WINDOW_ENTRIES; entry++) begin
      cand[C_HOST+entry]  = lookup_op(i_host_cmd[entry], 1'b0);
      cand[C_STASH+entry] = lookup_op(i_stash_cmd[entry], 1'b1);
    end
    cand_valid = {
      i_stash_valid,
      i_host_valid,
      i_walk_valid,
      i_scrub_valid,
      i_replay_cand,
      i_fill_cand,
      i_fix_valid
    };
    cand_set = '0;
    cand_busy = 1'b0;
    cand_slots = '0;
    cand_res = '0;
    cand_set_busy = '0;
    for (int unsigned idx = 0; idx < CANDS; idx++) begin
      // Set interlock and correction holds
      cand_set  = cand[idx].la[SB+XB-1:SB];
      cand_busy = 1'b0;
      for (int unsigned stage = 1; stage < ST_LAST; stage++) begin
        if (track_r[stage].valid && track_r[stage].set == cand_set) begin
          cand_busy = 1'b1;
        end
      end
      for (int unsigned hold = 0; hold < FIX_DEPTH; hold++) begin
        if (idx != C_FIX && i_hold_valid[hold] && i_hold_la[hold][SB+XB-1:SB] == cand_set) begin
          cand_busy = 1'b1;
        end
      end
      cand_set_busy[idx] = cand_busy;

      // Port slots and reservations
      cand_slots[idx] = !(cand[idx].tag_rd && tag_busy_r[1]) &&
          !(cand[idx].data_early && data_busy_r[4]);
      cand_res[idx] = (!cand[idx].rsv_rsp || rsp_ok) && (!cand[idx].rsv_wbb || wbb_ok) &&
          (!cand[idx].rsv_pend || pend_ok) && (cand[idx].kind == KIND_FIX || fix_room) &&
          (!cand[idx].rsv_mshr || gen_ok || (cand[idx].host_pool && host_pool_ok));

      // Write-back claims on requests
      if (idx >= C_HOST && claim_r && cand[idx].rsv_wbb) begin
        cand_res[idx] = 1'b0;
      end
      if (idx >= C_STASH && host_claim_r && cand[idx].rsv_wbb) begin
        cand_res[idx] = 1'b0;
      end
    end
  end

  always_comb begin
    for (int unsigned idx = 0; idx < CANDS; idx++) begin
      cand_ok[idx] = cand_valid[idx] && !cand_set_busy[idx] && cand_slots[idx] && cand_res[idx];
    end
  end

  assign fix_ok = cand_ok[C_FIX];
  assign fill_ok = cand_ok[C_FILL];
  assign replay_ok = cand_ok[C_REPL];

  // An entry waits behind an older entry of its window with the same set,
  // which keeps the order of every line and of its pending entries. The
  // oldest entry left is the window's candidate.
  assign host_elig = cand_ok[C_HOST+:WINDOW_ENTRIES] & ~i_host_same_set;
  assign stash_elig = cand_ok[C_STASH+:WINDOW_ENTRIES] & ~i_stash_same_set;
  assign o_host_pick = oldest(host_elig);
  assign o_stash_pick = oldest(stash_elig);

  always_comb begin
    host_op   = '0;
    stash_op  = '0;
    host_iso  = 1'b0;
    stash_iso = 1'b0;
    for (int unsigned entry = 0; entry < WINDOW_ENTRIES; entry++) begin
      if (o_host_pick[entry]) begin
        host_op |= cand[C_HOST+entry];
        host_iso |= i_host_cmd[entry].hdr.iso || i_host_aged[entry];
      end
      if (o_stash_pick[entry]) begin
        stash_op |= cand[C_STASH+entry];
        stash_iso |= i_stash_cmd[entry].hdr.iso || i_stash_aged[entry];
      end
    end
  end

  // Requests and visits wait while a fill or replay is on offer. An offer can
  // be turned away for its set in the cycle after an op of that set issues,
  // and no op of lower priority may take the set of a waiting MSHR then.
  assign mshr_offer = i_fill_cand || i_replay_cand;
  assign host_ok = (host_elig != '0) && !mshr_offer;
  assign stash_ok = (stash_elig != '0) && !mshr_offer;
  assign scrub_ok = cand_ok[C_SCRUB] && !mshr_offer;
  assign walk_ok = cand_ok[C_WALK] && !mshr_offer;

  // Waited stash candidate. The waited entries are the oldest of the window,
  // so any eligible waited entry means the candidate itself has waited, and
  // the OR stays off the pick.
  assign stash_waited = (stash_elig & i_stash_waited) != '0;

  // Ahead of fills and replays unless one is owed, and then only with none on
  // offer. Fill and replay eligibility imply an offer, so one select placed
  // under the correction covers both rows.
  assign waited_ok = stash_waited && !(owed_r && mshr_offer);

  // ==========================================================================
  // Priority and the host/stash arbiter
  // ==========================================================================

  // Aged visits first
  assign new_req  = (i_enable && !fix_ok && !waited_ok && !fill_ok && !replay_ok &&
                     !(walk_ok && i_walk_aged) && !(scrub_ok && i_scrub_aged)) ?
      {stash_ok, host_ok} : 2'b00;
  assign new_iso = {stash_iso, host_iso};
  assign new_take = (new_gnt != '0);

  hly_arb #(
      .N(2)
  ) u_new_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (new_req),
      .i_iso      (new_iso),
      .i_low      ('0),
      .i_age_limit(i_age_limit),
      .i_take     (new_take),
      .o_gnt      (new_gnt),
      .o_gnt_idx  (new_idx)
  );

  always_comb begin
    issue_op      = '0;
    o_fix_take    = 1'b0;
    o_fill_take   = 1'b0;
    o_replay_take = 1'b0;
    o_host_take   = '0;
    o_stash_take  = '0;
    o_scrub_take  = 1'b0;
    o_walk_take   = 1'b0;
    o_payload     = '0;
    use_gen       = 1'b0;
    use_host      = 1'b0;
    req_take      = 1'b0;
    waited_take   = 1'b0;
    if (!i_enable) begin
      issue_op = '0;
    end else if (fix_ok) begin
      issue_op   = fix_op;
      o_fix_take = 1'b1;
    end else if (waited_ok) begin
      issue_op     = stash_op;
      o_stash_take = o_stash_pick;
      o_payload    = i_stash_payload;
      req_take     = 1'b1;
      waited_take  = 1'b1;
    end else if (fill_ok) begin
      issue_op    = fill_op;
      o_fill_take = 1'b1;
    end else if (replay_ok) begin
      issue_op      = replay_op;
      o_replay_take = 1'b1;
    end else if (walk_ok && i_walk_aged) begin
      issue_op    = walk_op;
      o_walk_take = 1'b1;
    end else if (scrub_ok && i_scrub_aged) begin
      issue_op     = scrub_op;
      o_scrub_take = 1'b1;
    end else if (new_take) begin
      req_take = 1'b1;
      if (new_idx) begin
        issue_op     = stash_op;
        o_stash_take = o_stash_pick;
        o_payload    = i_stash_payload;
      end else begin
        issue_op    = host_op;
        o_host_take = o_host_pick;
        o_payload   = i_host_payload;
      end
    end else if (walk_ok) begin
      issue_op    = walk_op;
      o_walk_take = 1'b1;
    end else if (scrub_ok) begin
      issue_op     = scrub_op;
      o_scrub_take = 1'b1;
    end

    // Host read pool first
    if (req_take) begin
      use_host           = issue_op.rsv_mshr && issue_op.host_pool && host_pool_ok;
      use_gen            = issue_op.rsv_mshr && !use_host;
      issue_op.host_pool = use_host;
    end
  end

  // ==========================================================================
  // Owed fill and write-back claim
  // ==========================================================================

  assign owed_nxt = (waited_take && mshr_offer) || (owed_r && !o_fill_take && !o_replay_take);

  // Raised by a fill, replay or write-back visit short of a write-back entry,
  // and held while one of them waits until it issues with its entry
  assign claim_wait = (i_fill_cand && fill_op.rsv_wbb) || (i_replay_cand && replay_op.rsv_wbb) ||
      (i_walk_valid && i_walk_wb);
  assign claim_served = (o_fill_take || o_replay_take || o_walk_take) && issue_op.rsv_wbb;
  assign claim_nxt = claim_wait && (!wbb_ok || (claim_r && !claim_served));

  // An aged host write short of an entry keeps the next one from the stash,
  // because waited stash writes would otherwise take every entry freed
  always_comb begin
    host_claim_wait = 1'b0;
    for (int unsigned entry = 0; entry < WINDOW_ENTRIES; entry++) begin
      if (i_host_valid[entry] && i_host_aged[entry] && cand[C_HOST+entry].rsv_wbb) begin
        host_claim_wait = 1'b1;
      end
    end
  end

  assign host_claim_nxt = host_claim_wait &&
      (!wbb_ok || (host_claim_r && !((o_host_take != '0) && issue_op.rsv_wbb)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r       <= 1'b0;
      claim_r      <= 1'b0;
      host_claim_r <= 1'b0;
    end else begin
      owed_r       <= owed_nxt;
      claim_r      <= claim_nxt;
      host_claim_r <= host_claim_nxt;
    end
  end

  // Pending buffer read, a replay's own payload or the overlay of its line. The
  // address follows the fill's readiness alone to keep the priority chain off
  // it, which is safe because a ready fill is taken unless a fix, which reads
  // nothing, goes first.
  always_comb begin
    o_pend_rd = 1'b0;
    if (o_replay_take) begin
      o_pend_rd = 1'b1;
    end else if (o_fill_take) begin
      o_pend_rd = fill_op.ovl;
    end
    if (fill_ok) begin
      o_pend_rd_id = i_mshr_ovl_id[i_fill_id];
    end else begin
      o_pend_rd_id = replay_op.ovl ? i_mshr_ovl_id[i_replay_id] : i_replay_pend;
    end
  end

  assign o_op = issue_op;

  // ==========================================================================
  // Stage records and port tables
  // ==========================================================================

  // Only late data writes and tag writes can meet a later op, because every
  // op takes its tag read and early data slot at the same offsets. Both land
  // in the slots of the op issued four cycles later.

  always_comb begin
    track_nxt          = '0;
    track_nxt.valid    = issue_op.valid;
    track_nxt.set      = issue_op.la[SB+XB-1:SB];
    track_nxt.mshr_op  = issue_op.kind == KIND_FILL || issue_op.replay;
    track_nxt.mshr     = issue_op.mshr;
    track_nxt.rsv_gen  = use_gen;
    track_nxt.rsv_host = use_host;
    track_nxt.rsv_pend = issue_op.rsv_pend;
    track_nxt.rsv_wbb  = issue_op.rsv_wbb;
    track_nxt.rsv_rsp  = issue_op.rsv_rsp;
    track_nxt.rsv_fix  = issue_op.kind != KIND_FIX;

    tag_busy_nxt       = {1'b0, tag_busy_r[4:2]};
    data_busy_nxt      = {1'b0, data_busy_r[7:5]};
    if (issue_op.valid) begin
      tag_busy_nxt[4]  = issue_op.tag_wr;
      data_busy_nxt[7] = issue_op.data_late;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned stage = 1; stage <= ST_LAST; stage++) begin
        track_r[stage] <= '0;
      end
      tag_busy_r  <= '0;
      data_busy_r <= '0;
    end else begin
      track_r[1] <= track_nxt;
      for (int unsigned stage = 2; stage <= ST_LAST; stage++) begin
        track_r[stage] <= track_r[stage-1];
      end
      tag_busy_r  <= tag_busy_nxt;
      data_busy_r <= data_busy_nxt;
    end
  end

  always_comb begin
    o_mshr_busy = '0;
    for (int unsigned stage = 1; stage <= ST_WRITE; stage++) begin
      if (track_r[stage].valid && track_r[stage].mshr_op) begin
        o_mshr_busy[track_r[stage].mshr] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // MSHR sets under interlock or hold
  // ==========================================================================

  // The vector is registered to keep the set compares off the grant path.
  // Stages 1 to ST_LAST-2 now are stages 2 to ST_LAST-1 in the next cycle,
  // so only the op issued now and a hold pushed now are seen a cycle late,
  // and such an entry is offered for one cycle and declined.
  mshr_vec_t blocked_nxt;
  mshr_vec_t blocked_r;
  set_t      mshr_set;

  always_comb begin
    blocked_nxt = '0;
    mshr_set    = '0;
    for (int unsigned idx = 0; idx < MSHRS; idx++) begin
      mshr_set = i_mshr_la[idx][SB+XB-1:SB];
      for (int unsigned stage = 1; stage < ST_LAST - 1; stage++) begin
        if (track_r[stage].valid && track_r[stage].set == mshr_set) begin
          blocked_nxt[idx] = 1'b1;
        end
      end
      for (int unsigned hold = 0; hold < FIX_DEPTH; hold++) begin
        if (i_hold_valid[hold] && i_hold_la[hold][SB+XB-1:SB] == mshr_set) begin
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

  assign o_mshr_blocked = blocked_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_fix_take, o_fill_take, o_replay_take, |o_host_take, |o_stash_take, o_scrub_take, o_walk_take}
  ));

  // Set interlock check
  logic issue_set_free;

  always_comb begin
    issue_set_free = 1'b1;
    for (int unsigned stage = 1; stage < ST_LAST; stage++) begin
      if (track_r[stage].valid && track_r[stage].set == issue_op.la[SB+XB-1:SB]) begin
        issue_set_free = 1'b0;
      end
    end
    for (int unsigned hold = 0; hold < FIX_DEPTH; hold++) begin
      if (issue_op.kind != KIND_FIX && i_hold_valid[hold] &&
          i_hold_la[hold][SB+XB-1:SB] == issue_op.la[SB+XB-1:SB]) begin
        issue_set_free = 1'b0;
      end
    end
  end

  a_set_interlock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_op.valid |-> issue_set_free);

  a_tag_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_op.valid && issue_op.tag_rd |-> !tag_busy_r[1]);

  a_data_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_op.valid && issue_op.data_early |-> !data_busy_r[4]);

  // Port use of the ops in flight, kept apart from the reservation table
  logic [ST_LAST:1] tag_wr_seen_r;
  logic [ST_LAST:1] data_late_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_wr_seen_r    <= '0;
      data_late_seen_r <= '0;
    end else begin
      tag_wr_seen_r    <= {tag_wr_seen_r[ST_LAST-1:1], issue_op.valid && issue_op.tag_wr};
      data_late_seen_r <= {data_late_seen_r[ST_LAST-1:1], issue_op.valid && issue_op.data_late};
    end
  end

  // The op issued now reads the tag array in stage 1 and the data array in
  // stage ST_WRITE
  a_tag_read_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_op.valid && issue_op.tag_rd |-> !tag_wr_seen_r[ST_TAG_WR-1]);

  a_data_early_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_op.valid && issue_op.data_early |-> !data_late_seen_r[ST_DATA_WR-ST_WRITE]);

  // A fill or replay turned away for its set is offered again at most once,
  // when a correction of that set is queued in the same cycle
  a_replay_offer_moves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_replay_cand && cand_set_busy[C_REPL] ##1
      $past(i_rst_n) && i_replay_cand && cand_set_busy[C_REPL] && $stable(i_replay_id) ##1
      $past(i_rst_n) |-> !(i_replay_cand && cand_set_busy[C_REPL] && $stable(i_replay_id)));

  a_fill_offer_moves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_cand && cand_set_busy[C_FILL] ##1
      $past(i_rst_n) && i_fill_cand && cand_set_busy[C_FILL] && $stable(i_fill_id) ##1
      $past(i_rst_n) |-> !(i_fill_cand && cand_set_busy[C_FILL] && $stable(i_fill_id)));

  a_no_issue_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable |-> !issue_op.valid);

  // Two ops of one set never issue in consecutive cycles
  a_set_not_back_to_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_op.valid && track_r[1].valid |-> issue_op.la[SB+XB-1:SB] != track_r[1].set);

  // A taken entry has no older valid entry of its set in its window
  logic host_older_set;
  logic stash_older_set;

  always_comb begin
    host_older_set  = 1'b0;
    stash_older_set = 1'b0;
    for (int unsigned entry = 0; entry < WINDOW_ENTRIES; entry++) begin
      for (int unsigned older = 0; older < entry; older++) begin
        if (o_host_take[entry] && i_host_valid[older] &&
            i_host_cmd[older].la[SB+XB-1:SB] == i_host_cmd[entry].la[SB+XB-1:SB]) begin
          host_older_set = 1'b1;
        end
        if (o_stash_take[entry] && i_stash_valid[older] &&
            i_stash_cmd[older].la[SB+XB-1:SB] == i_stash_cmd[entry].la[SB+XB-1:SB]) begin
          stash_older_set = 1'b1;
        end
      end
    end
  end

  a_window_set_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !host_older_set && !stash_older_set);

  // A full-line write hits, installs or parks, and never takes an MSHR
  a_full_write_no_mshr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_op.valid && issue_op.kind == KIND_LOOKUP && issue_op.hdr.op == OP_WRITE &&
      issue_op.hdr.full |-> !issue_op.rsv_mshr && !use_gen && !use_host);

  // --------------------------------------------------------------------------
  // Stash share
  // --------------------------------------------------------------------------

  logic       waited_pass;
  logic [3:0] slot_taken;
  logic       slot_wait;
  logic       mshr_take;
  logic       request_wbb_take;
  logic       request_wbb_wait;

  always_comb begin
    request_wbb_wait = 1'b0;
    for (int unsigned entry = 0; entry < WINDOW_ENTRIES; entry++) begin
      if ((i_host_valid[entry] && cand[C_HOST+entry].rsv_wbb) ||
          (i_stash_valid[entry] && cand[C_STASH+entry].rsv_wbb)) begin
        request_wbb_wait = 1'b1;
      end
    end
  end

  // Bit k is the lookup slot of the op issued k cycles from now
  assign slot_taken = {
    tag_busy_r[4] || data_busy_r[7],
    tag_busy_r[3] || data_busy_r[6],
    tag_busy_r[2] || data_busy_r[5],
    tag_busy_r[1] || data_busy_r[4]
  };

  // A waited stash entry short of its slots only, with the next three taken
  always_comb begin
    slot_wait = 1'b0;
    for (int unsigned entry = 0; entry < WINDOW_ENTRIES; entry++) begin
      if (i_stash_valid[entry] && i_stash_waited[entry] && !i_stash_same_set[entry] &&
          !cand_set_busy[C_STASH+entry] && cand_res[C_STASH+entry] &&
          !cand_slots[C_STASH+entry]) begin
        slot_wait = 1'b1;
      end
    end
    slot_wait = slot_wait && (slot_taken == '1);
  end

  assign waited_pass = ((o_stash_take & i_stash_waited) != '0) && mshr_offer;
  assign mshr_take = o_fill_take || o_replay_take;
  assign request_wbb_take = ((o_host_take != '0) || (o_stash_take != '0)) && issue_op.rsv_wbb;

  a_waited_not_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mshr_take |-> !(stash_waited && !owed_r));

  a_one_pass_per_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      waited_pass ##1 $past(i_rst_n) |-> !waited_pass until mshr_take);

  // The slot four cycles on is left to the waiting stash entry, because every
  // op but a correction needs the current lookup slot, which is taken
  a_slot_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_wait |-> !(issue_op.valid && issue_op.kind != KIND_FIX &&
                      (issue_op.tag_wr || issue_op.data_late)));

  a_claim_stops_requests :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) claim_r |-> !request_wbb_take);

  a_host_claim_stops_stash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      host_claim_r |-> !((o_stash_take != '0) && issue_op.rsv_wbb));

  c_waited_passes_fill :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) waited_pass);

  c_owed_fill_issues :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) owed_r && mshr_take);

  c_slot_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) slot_wait);

  c_host_claim :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      host_claim_r && (o_host_take != '0) && issue_op.rsv_wbb);

  c_claim_stops_requests :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) claim_r && request_wbb_wait);
`endif

endmodule
