// ============================================================================
// hly_slice_decide.sv : slice tag compare, victim choice and decision
// ============================================================================

module hly_slice_decide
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
    input  logic                                   i_op_valid,
    input  op_kind_e                               i_op_kind,
    input  logic                                   i_op_replay,
    input  logic                                   i_op_host_pool,
    input  logic                                   i_op_tag_rd,
    input  mshr_id_t                               i_op_mshr,
    input  pend_id_t                               i_op_pend,
    input  way_t                                   i_op_way,
    input  la_t                                    i_op_la,
    input  req_hdr_t                               i_op_hdr,
    input  way_mask_t                              i_part_mask,
    input  way_mask_t                              i_locked,
    input  logic           [WAYS-1:0][ENTRY_W-1:0] i_tag_rdata,
    input  logic           [WAYS-1:0]              i_tag_single,
    input  logic           [WAYS-1:0]              i_tag_double,
    input  hly_set_state_t                         i_st_rdata,
    input  logic                                   i_st_single,
    input  logic                                   i_st_double,
    input  logic                                   i_mshr_hit,
    input  mshr_id_t                               i_mshr_hit_id,
    input  mshr_vec_t                              i_mshr_serve_fill,
    input  mshr_vec_t                              i_mshr_fill_err,
    input  mshr_vec_t                              i_mshr_install,
    input  mshr_vec_t                              i_mshr_prim_valid,
    input  wbb_vec_t                               i_wmatch,
    input  wbb_id_t                                i_newest,
    input  wbb_vec_t                               i_wbb_valid,
    input  wbb_vec_t                               i_wbb_flight,
    input  wbb_vec_t                               i_wbb_full,
    input  logic                                   i_fix_poison,
    input  way_t                                   i_fix_way,
    input  hly_walk_cmd_t                          i_walk_cmd,
    input  logic                                   i_walk_first,
    input  way_mask_t                              i_walk_mask,
    output walk_res_t                              o_walk_res,
    output dec_t                                   o_dec,
    output mshr_cmd_t                              o_cmd,
    output logic                                   o_park,
    output logic                                   o_alloc_host,
    output hly_set_state_t                         o_st_new,
    output logic           [WAYS-1:0][ENTRY_W-1:0] o_tag_new,
    output way_mask_t                              o_match
);

  typedef logic [XB-1:0] set_t;
  typedef logic [TAG_BITS-1:0] ltag_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Stored tag's line address
  function automatic la_t line_of(ltag_t tag, set_t set);
    la_t        la;
    logic [7:0] low;
    la  = (la_t'(tag) << (SB + XB)) | (la_t'(set) << SB);
    low = 8'(SLICE_ID) ^ slice_of(la, SB, XB);
    for (int unsigned bit_idx = 0; bit_idx < SB; bit_idx++) begin
      la[bit_idx] = low[bit_idx];
    end
    return la;
  endfunction

  // Ranges may wrap
  function automatic logic in_range(la_t la, la_t first, la_t last);
    logic above;
    logic below;
    above = (la >= first);
    below = (la <= last);
    return (first <= last) ? (above && below) : (above || below);
  endfunction

  function automatic logic [RRPV_W-1:0] insert_rrpv(logic nt);
    return nt ? 2'd3 : 2'd2;
  endfunction

  // ==========================================================================
  // Compare and victim choice
  // ==========================================================================

  set_t                       set3;
  hly_set_state_t             st_read;
  hly_set_state_t             st_base;
  hly_set_state_t             st_aged;
  way_mask_t                  tag_lost;
  lost_count_t    [PARTS-1:0] lost_count;
  way_mask_t                  read_valid;
  way_mask_t                  match;
  logic                       hit;
  way_t                       hit_way;
  way_mask_t                  part_mask;
  way_mask_t                  allowed;
  logic                       victim_found;
  way_t                       victim_way;
  way_t                       la_way;
  logic                       victim_dirty;
  logic                       sec_miss;
  wbb_vec_t                   wlive;
  logic                       newest_ok;
  logic                       newest_full;
  logic                       newest_flight;
  logic                       serve_fill;
  logic                       lost_dirty;
  way_mask_t                  walk_match;
  way_mask_t                  walk_dirty;
  way_mask_t                  walk_act;
  way_mask_t                  walk_todo;
  way_mask_t                  walk_cand;
  logic                       walk_found;
  way_t                       walk_way;
  logic           [  WAY_W:0] walk_kept;

  assign set3 = i_op_la[SB+XB-1:SB];
  assign la_way = (i_op_kind == KIND_SCRUB) ? i_op_way :
      (i_op_kind == KIND_WALK) ? walk_way : victim_way;
  assign part_mask = i_part_mask;
  assign o_match = (i_op_valid && i_op_tag_rd) ? match : '0;
  assign allowed = part_mask & ~i_locked;
  assign sec_miss = i_mshr_hit && !(i_op_replay && i_mshr_hit_id == i_op_mshr);
  assign serve_fill = i_op_replay && i_mshr_serve_fill[i_op_mshr];

  // Lost ways and sets
  always_comb begin
    st_read    = i_st_double ? '0 : i_st_rdata;
    lost_dirty = i_st_double;
    st_base    = st_read;
    tag_lost   = '0;
    match      = '0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      read_valid[way] = st_read[way].valid;
      if (i_op_tag_rd && st_read[way].valid && i_tag_double[way]) begin
        tag_lost[way]      = 1'b1;
        lost_dirty         = lost_dirty || st_read[way].dirty;
        st_base[way].valid = 1'b0;
      end
      match[way] = st_base[way].valid && (i_tag_rdata[way][TAG_BITS-1:0] == i_op_la[LA_W-1:SB+XB]);
    end
  end

  // A lost line leaves the partition that its entry reads. Visits may also
  // drop, consume or evict a line of their own in the same cycle.
  always_comb begin
    for (int unsigned part = 0; part < PARTS; part++) begin
      lost_count[part] = '0;
      for (int unsigned way = 0; way < WAYS; way++) begin
        lost_count[part] += lost_count_t'(tag_lost[way] &&
                                          i_tag_rdata[way][ENTRY_W-1:TAG_BITS] == part_t'(part));
      end
    end
  end

  always_comb begin
    hit     = (match != '0);
    hit_way = '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (match[way]) begin
        hit_way = WAY_W'(way);
      end
    end
  end

  hly_slice_rrip u_rrip (
      .i_state  (st_base),
      .i_allowed(allowed),
      .o_found  (victim_found),
      .o_way    (victim_way),
      .o_aged   (st_aged)
  );

  assign victim_dirty = st_base[victim_way].valid && st_base[victim_way].dirty &&
      !st_base[victim_way].poison;

  // ==========================================================================
  // Maintenance visit
  // ==========================================================================

  // The first visit of a set takes every matching way that needs work, later
  // visits only the ways left in the walker's mask that still need it. Each
  // visit handles the lowest such way that no MSHR locks.
  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      walk_dirty[way] = st_base[way].dirty && !st_base[way].poison;
      unique case (i_walk_cmd.scope)
        WALK_RANGE: begin
          walk_match[way] = in_range(line_of(i_tag_rdata[way][TAG_BITS-1:0], set3),
                                     i_walk_cmd.first, i_walk_cmd.last);
        end
        WALK_PART: walk_match[way] = (i_tag_rdata[way][ENTRY_W-1:TAG_BITS] == i_walk_cmd.part);
        WALK_ALL:  walk_match[way] = 1'b1;
        default:   walk_match[way] = 1'b0;
      endcase
      walk_match[way] = walk_match[way] && st_base[way].valid;
    end

    unique case (i_walk_cmd.op)
      WALK_CLEAN:     walk_act = walk_match & walk_dirty;
      WALK_INVAL:     walk_act = walk_match & ~walk_dirty;
      WALK_CLEAN_INV: walk_act = walk_match;
      default:        walk_act = '0;
    endcase
    walk_todo  = (i_walk_first ? '1 : i_walk_mask) & walk_act;
    walk_cand  = walk_todo & ~i_locked;

    walk_found = (walk_cand != '0);
    walk_way   = '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (walk_cand[way]) begin
        walk_way = WAY_W'(way);
      end
    end

    walk_kept = '0;
    if (i_walk_first && i_walk_cmd.op == WALK_INVAL) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        walk_kept += (WAY_W + 1)'(walk_match[way] && walk_dirty[way]);
      end
    end
  end

  always_comb begin
    o_walk_res       = '0;
    o_walk_res.valid = i_op_valid && i_op_kind == KIND_WALK;
    o_walk_res.mask  = walk_todo;
    o_walk_res.kept  = walk_kept;
    if (walk_found) begin
      o_walk_res.mask[walk_way] = 1'b0;
    end
  end

  // Write-back buffer state
  always_comb begin
    wlive         = i_wmatch & i_wbb_valid;
    newest_ok     = wlive[i_newest];
    newest_full   = newest_ok && i_wbb_full[i_newest];
    newest_flight = newest_ok && i_wbb_flight[i_newest];
  end

  // Op decision
  always_comb begin
    o_dec             = '0;
    o_dec.wmatch      = wlive;
    o_dec.err_tag     = lost_dirty && (i_op_kind != KIND_FIX);
    o_dec.victim_la   = line_of(i_tag_rdata[la_way][TAG_BITS-1:0], set3);
    o_dec.victim_part = part_t'(i_tag_rdata[la_way][ENTRY_W-1:TAG_BITS]);
    o_st_new          = st_base;
    o_tag_new         = i_tag_rdata;
    o_cmd             = '0;
    o_cmd.id          = i_op_mshr;
    o_cmd.la          = i_op_la;
    o_cmd.prim        = i_op_hdr;
    o_dec.wbb_id      = i_newest;
    o_park            = 1'b0;
    o_alloc_host      = i_op_host_pool;

    if (i_op_valid && i_op_kind == KIND_LOOKUP) begin
      o_dec.evt.part = i_op_hdr.part;
      if (!i_op_replay) begin
        o_dec.evt.hit  = hit && !sec_miss;
        o_dec.evt.miss = !hit || sec_miss;
      end

      if (sec_miss) begin
        // Secondary miss, park behind MSHR
        o_park     = 1'b1;
        o_cmd.park = 1'b1;
        o_cmd.id   = i_mshr_hit_id;
      end else if (hit) begin
        o_dec.way      = hit_way;
        o_dec.poisoned = st_base[hit_way].poison;
        o_cmd.pop      = i_op_replay;
        unique case (i_op_hdr.op)
          OP_READ, OP_BYP_READ: begin
            o_dec.data_rd = 1'b1;
            o_dec.ecc_chk = 1'b1;
            o_dec.rsp     = 1'b1;
            o_dec.rsp_src = RSP_RAM;
            o_dec.rsp_err = st_base[hit_way].poison;
            if (!i_op_hdr.nt) begin
              o_st_new[hit_way].rrpv = '0;
            end
          end
          OP_CONSUME: begin
            o_dec.data_rd            = 1'b1;
            o_dec.ecc_chk            = 1'b1;
            o_dec.rsp                = 1'b1;
            o_dec.rsp_src            = RSP_RAM;
            o_dec.rsp_err            = st_base[hit_way].poison;
            o_dec.evt.consume        = 1'b1;
            o_st_new[hit_way].valid  = 1'b0;
            o_st_new[hit_way].dirty  = 1'b0;
            o_st_new[hit_way].poison = 1'b0;
          end
          default: begin
            o_dec.rsp = 1'b1;
            if (i_op_hdr.full) begin
              o_dec.data_wr            = 1'b1;
              o_dec.wr_src             = WR_PAY;
              o_st_new[hit_way].dirty  = 1'b1;
              o_st_new[hit_way].poison = 1'b0;
              if (!i_op_hdr.nt) begin
                o_st_new[hit_way].rrpv = '0;
              end
            end else if (st_base[hit_way].poison) begin
              // Partial write over poison
              o_dec.put_req           = 1'b1;
              o_dec.wbb_load          = newest_flight;
              o_dec.wbb_older         = newest_flight;
              o_dec.evt.inval         = 1'b1;
              o_st_new[hit_way].valid = 1'b0;
              o_st_new[hit_way].dirty = 1'b0;
            end else begin
              // Partial write hit
              o_dec.data_rd           = 1'b1;
              o_dec.ecc_chk           = 1'b1;
              o_dec.data_wr           = 1'b1;
              o_dec.wr_src            = WR_MERGE;
              o_dec.wbb_load          = newest_flight;
              o_dec.wbb_older         = newest_flight;
              o_st_new[hit_way].dirty = 1'b1;
              if (!i_op_hdr.nt) begin
                o_st_new[hit_way].rrpv = '0;
              end
            end
          end
        endcase
      end else if (is_read_op(i_op_hdr.op)) begin
        if (serve_fill && i_op_hdr.op != OP_CONSUME) begin
          // Answer from fill data
          o_dec.rsp     = 1'b1;
          o_dec.rsp_src = RSP_FB;
          o_dec.rsp_err = i_mshr_fill_err[i_op_mshr];
          o_dec.fb_rd   = 1'b1;
          o_cmd.pop     = 1'b1;
        end else if (newest_full) begin
          o_dec.rsp      = 1'b1;
          o_dec.rsp_src  = RSP_WBB;
          o_dec.wbb_load = 1'b1;
          o_cmd.pop      = i_op_replay;
        end else begin
          o_cmd.alloc      = !i_op_replay;
          o_cmd.arm        = 1'b1;
          o_cmd.pop        = i_op_replay;
          o_cmd.prim_valid = 1'b1;
          o_cmd.install    = (i_op_hdr.op == OP_READ) && (part_mask != '0);

          // Overlay partial entries
          if (newest_ok) begin
            o_dec.wbb_load = 1'b1;
            o_dec.ovl_park = 1'b1;
            o_cmd.ovl      = 1'b1;
            o_cmd.keep     = i_op_replay;
            o_cmd.ovl_id   = i_op_pend;
          end
        end
      end else if (i_op_hdr.op == OP_WRITE && i_op_hdr.full && victim_found) begin
        // Full-line write miss
        o_dec.rsp = 1'b1;
        o_dec.way = victim_way;
        o_dec.tag_wr = 1'b1;
        o_dec.data_rd = victim_dirty;
        o_dec.ecc_chk = victim_dirty;
        o_dec.evict = victim_dirty;
        o_dec.data_wr = 1'b1;
        o_dec.wr_src = WR_PAY;
        o_dec.evt.fill = 1'b1;
        o_dec.evt.fill_part = i_op_hdr.part;
        o_dec.evt.evict = st_base[victim_way].valid;
        o_dec.evt.evict_part = part_t'(i_tag_rdata[victim_way][ENTRY_W-1:TAG_BITS]);
        o_cmd.pop = i_op_replay;
        o_st_new = st_aged;
        o_st_new[victim_way] = '{
            valid: 1'b1,
            dirty: 1'b1,
            poison: 1'b0,
            rrpv: insert_rrpv(i_op_hdr.nt)
        };
        o_tag_new[victim_way] = {i_op_hdr.part, i_op_la[LA_W-1:SB+XB]};
      end else if (i_op_hdr.op == OP_WRITE && !i_op_hdr.full && part_mask != '0) begin
        // Partial write miss fetches the line and waits at the head of its
        // list. The line's newest write-back entry goes under the write's own
        // bytes, so its replay lays both over the memory data.
        o_cmd.alloc     = !i_op_replay;
        o_cmd.arm       = 1'b1;
        o_cmd.install   = 1'b1;
        o_cmd.park      = !i_op_replay;
        o_park          = !i_op_replay;
        o_dec.wbb_load  = newest_ok;
        o_dec.wbb_older = newest_ok;
        o_dec.ovl_park  = newest_ok && i_op_replay;
      end else begin
        // Bypass or unallocated write
        o_dec.rsp       = 1'b1;
        o_dec.put_req   = 1'b1;
        o_dec.wbb_load  = newest_flight;
        o_dec.wbb_older = newest_flight;
        o_cmd.pop       = i_op_replay;
      end
    end

    if (i_op_valid && i_op_kind == KIND_FILL) begin
      o_cmd.fill_done = 1'b1;
      o_dec.rsp       = i_mshr_prim_valid[i_op_mshr];
      o_dec.rsp_src   = RSP_FB;
      o_dec.rsp_err   = i_mshr_fill_err[i_op_mshr];
      o_dec.fb_rd     = 1'b1;
      if (i_mshr_install[i_op_mshr] && part_mask != '0 && victim_found) begin
        o_cmd.install = 1'b1;
        o_cmd.way = victim_way;
        o_dec.way = victim_way;
        o_dec.tag_wr = 1'b1;
        o_dec.data_rd = victim_dirty;
        o_dec.ecc_chk = victim_dirty;
        o_dec.evict = victim_dirty;
        o_dec.data_wr = 1'b1;
        o_dec.wr_src = WR_FB;
        o_dec.evt.fill = 1'b1;
        o_dec.evt.fill_part = i_op_hdr.part;
        o_dec.evt.evict = st_base[victim_way].valid;
        o_dec.evt.evict_part = part_t'(i_tag_rdata[victim_way][ENTRY_W-1:TAG_BITS]);
        o_st_new = st_aged;
        o_st_new[victim_way] = '{
            valid: 1'b1,
            dirty: 1'b0,
            poison: i_mshr_fill_err[i_op_mshr],
            rrpv: insert_rrpv(i_op_hdr.nt)
        };
        o_tag_new[victim_way] = {i_op_hdr.part, i_op_la[LA_W-1:SB+XB]};
      end
    end

    // Walker visit
    if (i_op_valid && i_op_kind == KIND_WALK && walk_found) begin
      o_dec.way = walk_way;
      if (walk_dirty[walk_way] && i_walk_cmd.op != WALK_INVAL) begin
        o_dec.data_rd = 1'b1;
        o_dec.ecc_chk = 1'b1;
        o_dec.evict = 1'b1;
        o_dec.fixable = (i_walk_cmd.op == WALK_CLEAN);
        o_st_new[walk_way].dirty = 1'b0;
      end
      if (i_walk_cmd.op != WALK_CLEAN) begin
        o_dec.evt.inval           = 1'b1;
        o_dec.evt.part            = part_t'(i_tag_rdata[walk_way][ENTRY_W-1:TAG_BITS]);
        o_st_new[walk_way].valid  = 1'b0;
        o_st_new[walk_way].dirty  = 1'b0;
        o_st_new[walk_way].poison = 1'b0;
      end
    end

    // Scrub visit
    if (i_op_valid && i_op_kind == KIND_SCRUB && st_base[i_op_way].valid) begin
      o_dec.way        = i_op_way;
      o_dec.data_rd    = 1'b1;
      o_dec.ecc_chk    = 1'b1;
      o_dec.fixable    = 1'b1;
      o_dec.err_victim = 1'b1;
      o_dec.poisoned   = st_base[i_op_way].poison;
    end

    // A partial write sets dirty before its read is checked, so the poison
    // correction clears it to keep poisoned lines clean
    if (i_op_valid && i_op_kind == KIND_FIX && i_fix_poison) begin
      o_st_new[i_fix_way].poison = o_st_new[i_fix_way].valid;
      o_st_new[i_fix_way].dirty  = 1'b0;
    end

    o_cmd.stop_fill = i_op_valid && i_op_kind == KIND_LOOKUP &&
        i_op_replay && !sec_miss && o_dec.rsp_src != RSP_FB;

    // Tag corrections
    o_dec.fix_tag = i_op_valid && i_op_tag_rd && !o_dec.tag_wr &&
        ((i_tag_single & read_valid) != '0);
    o_dec.st_wr = i_op_valid && (o_st_new != st_read || i_st_single || i_st_double ||
                                 tag_lost != '0);
    o_dec.ecc_corr = i_op_valid &&
        ((i_op_tag_rd && (i_tag_single & read_valid) != '0) || i_st_single);
    o_dec.err_victim = o_dec.err_victim || o_dec.evict;
    if (o_dec.rsp_src == RSP_RAM && i_op_hdr.op != OP_CONSUME && i_op_kind == KIND_LOOKUP) begin
      o_dec.fixable = 1'b1;
    end
    o_dec.evt.lost = i_op_valid ? lost_count : '0;
  end

endmodule
