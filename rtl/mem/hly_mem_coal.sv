// ============================================================================
// hly_mem_coal.sv : write-back coalescing slots of the memory port
// ============================================================================

module hly_mem_coal
  import hly_pkg::*;
  import hly_mem_pkg::*;
#(
    parameter  int unsigned NS     = 4,
    parameter  int unsigned SLOTS  = 8,
    localparam int unsigned SL_W   = (NS > 1) ? $clog2(NS) : 1,
    localparam int unsigned SLOT_W = $clog2(SLOTS)
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input hly_mem_cfg_t i_cfg,
    input part_vec_t    i_wr_low,

    // Slice write-backs
    input  logic        [NS-1:0] i_wr_valid,
    input  hly_mem_wr_t [NS-1:0] i_wr,
    output logic        [NS-1:0] o_wr_ready,

    // Closed slots to send
    output logic [SLOTS-1:0] o_ready,
    output logic [SLOTS-1:0] o_iso,
    output logic [SLOTS-1:0] o_low,

    // Run of the issued slot
    input  logic                                  i_issue,
    input  logic     [     SLOT_W-1:0]            i_issue_slot,
    output pos_vec_t                              o_issue_run,
    output block_t                                o_issue_block,
    output logic     [BLOCK_LINES-1:0][ SL_W-1:0] o_issue_slice,
    output logic     [BLOCK_LINES-1:0][WBB_W-1:0] o_issue_wbb,

    // W beat of a slot line
    // The data and mask follow a cycle later and hold until the next beat.
    input  logic               i_beat,
    input  logic  [SLOT_W-1:0] i_beat_slot,
    input  pos_t               i_beat_pos,
    output part_t              o_beat_part,
    output line_t              o_beat_data,
    output mask_t              o_beat_mask
);

  localparam int unsigned NS_W = $clog2((NS > 1) ? NS : 2);
  localparam int unsigned LINES = BLOCK_LINES;

  typedef logic [SL_W-1:0] slice_idx_t;

  typedef struct packed {
    mask_t mask;
    line_t data;
  } slot_line_t;

  // Slot states
  typedef enum logic [1:0] {
    SLOT_FREE   = 2'd0,
    SLOT_OPEN   = 2'd1,
    SLOT_CLOSED = 2'd2
  } slot_state_e;

  // ==========================================================================
  // Write-back intake
  // ==========================================================================

  slot_state_e                             slot_state_r  [SLOTS];
  slot_state_e                             slot_state_nxt[SLOTS];
  block_t                                  slot_block_r  [SLOTS];
  pos_vec_t                                slot_valid_r  [SLOTS];
  pos_vec_t                                slot_pend_r   [SLOTS];
  pos_vec_t                                slot_valid_nxt[SLOTS];
  pos_vec_t                                slot_pend_nxt [SLOTS];
  pos_vec_t                                slot_iso_r    [SLOTS];
  part_t       [     LINES-1:0]            slot_part_r   [SLOTS];
  logic        [COALESCE_W-1:0]            slot_timer_r  [SLOTS];
  slice_idx_t  [     LINES-1:0]            slot_slice_r  [SLOTS];
  logic        [     LINES-1:0][WBB_W-1:0] slot_wbb_r    [SLOTS];

  logic        [        NS-1:0]            in_valid;
  logic        [        NS-1:0]            in_iso;
  logic        [        NS-1:0]            in_low;
  hly_mem_wr_t [        NS-1:0]            in_head;
  logic        [        NS-1:0]            in_pop;
  logic        [        NS-1:0]            in_gnt;
  logic        [      NS_W-1:0]            in_idx;
  slice_idx_t                              in_slice;
  hly_mem_wr_t                             in_wr;
  block_t                                  in_block;
  pos_t                                    in_pos;
  logic        [     SLOTS-1:0]            merge_hit;
  logic        [     SLOTS-1:0]            slot_free;
  logic        [    SLOT_W-1:0]            merge_slot;
  logic        [    SLOT_W-1:0]            new_slot;
  logic                                    accept;
  logic                                    merge;
  logic                                    alloc;
  logic        [    SLOT_W-1:0]            fill_slot;

  // Input registers, so the ready of each slice comes from a count alone. The
  // head is a register of its own, because the slot match behind the arbiter
  // has no time left for a read-pointer mux.
  for (genvar slc = 0; slc < NS; slc++) begin : g_in
    hly_fifo_reg #(
        .T    (hly_mem_wr_t),
        .DEPTH(2)
    ) u_in_fifo (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(i_wr_valid[slc]),
        .i_push_data (i_wr[slc]),
        .o_push_ready(o_wr_ready[slc]),
        .o_pop_valid (in_valid[slc]),
        .o_pop_data  (in_head[slc]),
        .i_pop_ready (in_pop[slc]),
        .o_next_valid(),
        .o_next_data (),
        .o_count     ()
    );
  end

  always_comb begin
    for (int unsigned slc = 0; slc < NS; slc++) begin
      in_iso[slc] = in_head[slc].iso;
      in_low[slc] = i_wr_low[in_head[slc].part];
    end
  end

  hly_arb #(
      .N(NS)
  ) u_in_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (in_valid),
      .i_iso      (in_iso),
      .i_low      (in_low),
      .i_age_limit(i_cfg.age_limit),
      .i_take     (accept),
      .o_gnt      (in_gnt),
      .o_gnt_idx  (in_idx)
  );

  assign in_slice = (NS > 1) ? slice_idx_t'(in_idx) : '0;
  assign in_wr    = in_head[in_slice];
  assign in_block = in_wr.la[LA_W-1:2];
  assign in_pos   = in_wr.la[POS_W-1:0];

  // Join the open slot
  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      merge_hit[slot] = (slot_state_r[slot] == SLOT_OPEN) && (slot_block_r[slot] == in_block) &&
          !slot_valid_r[slot][in_pos];
      slot_free[slot] = (slot_state_r[slot] == SLOT_FREE);
    end
    merge_slot = '0;
    new_slot   = '0;
    for (int slot = int'(SLOTS) - 1; slot >= 0; slot--) begin
      if (merge_hit[slot]) begin
        merge_slot = SLOT_W'(slot);
      end
      if (slot_free[slot]) begin
        new_slot = SLOT_W'(slot);
      end
    end
  end

  assign merge     = (|in_valid) && (|merge_hit);
  assign alloc     = (|in_valid) && !(|merge_hit) && (|slot_free);
  assign accept    = merge || alloc;
  assign fill_slot = merge ? merge_slot : new_slot;
  assign in_pop    = accept ? in_gnt : '0;


  // ==========================================================================
  // Issue and W beats
  // ==========================================================================

  logic     [SLOT_W-1:0] issue_slot_idx;
  pos_vec_t              issue_run;
  logic                  issue_slot;
  logic                  w_beat;

  // A slot ranks lowest only while every line it has still to send is over budget
  pos_vec_t line_low[SLOTS];

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned pos = 0; pos < LINES; pos++) begin
        line_low[slot][pos] = i_wr_low[slot_part_r[slot][pos]];
      end
      o_ready[slot] = (slot_state_r[slot] == SLOT_CLOSED) && (slot_pend_r[slot] != '0);
      o_iso[slot]   = (slot_iso_r[slot] & slot_pend_r[slot]) != '0;
      o_low[slot]   = (slot_pend_r[slot] & ~line_low[slot]) == '0;
    end
  end

  assign issue_slot     = i_issue;
  assign issue_slot_idx = i_issue_slot;
  assign issue_run      = first_run(slot_pend_r[i_issue_slot]);
  assign o_issue_run    = issue_run;
  assign o_issue_block  = slot_block_r[i_issue_slot];
  assign o_issue_slice  = slot_slice_r[i_issue_slot];
  assign o_issue_wbb    = slot_wbb_r[i_issue_slot];
  assign w_beat         = i_beat;

  // ==========================================================================
  // Slot state
  // ==========================================================================

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      slot_state_nxt[slot] = slot_state_r[slot];
      slot_valid_nxt[slot] = slot_valid_r[slot];
      slot_pend_nxt[slot]  = slot_pend_r[slot];
      case (slot_state_r[slot])
        SLOT_FREE: begin
          if (alloc && (new_slot == SLOT_W'(slot))) begin
            slot_state_nxt[slot] = (i_cfg.coalesce_wait == '0) ? SLOT_CLOSED : SLOT_OPEN;
            slot_valid_nxt[slot] = pos_vec_t'(1) << in_pos;
            slot_pend_nxt[slot]  = pos_vec_t'(1) << in_pos;
          end
        end
        SLOT_OPEN: begin
          if ((&slot_valid_r[slot]) || (slot_timer_r[slot] >= i_cfg.coalesce_wait)) begin
            slot_state_nxt[slot] = SLOT_CLOSED;
          end
          if (merge && (merge_slot == SLOT_W'(slot))) begin
            slot_valid_nxt[slot][in_pos] = 1'b1;
            slot_pend_nxt[slot][in_pos]  = 1'b1;
          end
        end
        default: begin
          if (issue_slot && (issue_slot_idx == SLOT_W'(slot))) begin
            slot_pend_nxt[slot] = slot_pend_r[slot] & ~issue_run;
          end
          if (w_beat && (i_beat_slot == SLOT_W'(slot))) begin
            slot_valid_nxt[slot][i_beat_pos] = 1'b0;
          end
          if (slot_valid_r[slot] == '0) begin
            slot_state_nxt[slot] = SLOT_FREE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        slot_state_r[slot] <= SLOT_FREE;
        slot_valid_r[slot] <= '0;
        slot_pend_r[slot]  <= '0;
      end
    end else begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        slot_state_r[slot] <= slot_state_nxt[slot];
        slot_valid_r[slot] <= slot_valid_nxt[slot];
        slot_pend_r[slot]  <= slot_pend_nxt[slot];
      end
    end
  end

  // Block, timer and line owners
  always_ff @(posedge i_clk) begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (slot_state_r[slot] == SLOT_OPEN && slot_timer_r[slot] != '1) begin
        slot_timer_r[slot] <= slot_timer_r[slot] + COALESCE_W'(1);
      end
      if (accept && (fill_slot == SLOT_W'(slot))) begin
        if (alloc) begin
          slot_block_r[slot] <= in_block;
          slot_timer_r[slot] <= COALESCE_W'(1);
        end
        slot_slice_r[slot][in_pos] <= in_slice;
        slot_wbb_r[slot][in_pos]   <= in_wr.id;
        slot_iso_r[slot][in_pos]   <= in_wr.iso;
        slot_part_r[slot][in_pos]  <= in_wr.part;
      end
    end
  end

  // ==========================================================================
  // Slot lines
  // ==========================================================================

  // A closed slot is never written and is refilled two cycles after its last beat
  // read, so a read and a write of one entry never meet.
  slot_line_t in_line;
  slot_line_t beat_line;

  assign in_line = '{mask: in_wr.mask, data: in_wr.data};

  hly_rf_1r1w #(
      .WIDTH   ($bits(slot_line_t)),
      .DEPTH   (SLOTS * LINES),
      .READ_LAT(1)
  ) u_line_rf (
      .i_clk  (i_clk),
      .i_re   (w_beat),
      .i_raddr({i_beat_slot, i_beat_pos}),
      .o_rdata(beat_line),
      .i_we   (accept),
      .i_waddr({fill_slot, in_pos}),
      .i_wdata(in_line),
      .i_wmask('1)
  );

  assign o_beat_part = slot_part_r[i_beat_slot][i_beat_pos];
  assign o_beat_data = beat_line.data;
  assign o_beat_mask = beat_line.mask;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_issue_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> o_ready[i_issue_slot] && issue_run != '0);

  a_beat_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat |-> slot_state_r[i_beat_slot] == SLOT_CLOSED && slot_valid_r[i_beat_slot][i_beat_pos]);

  a_beat_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat |-> !slot_pend_r[i_beat_slot][i_beat_pos]);

  a_write_not_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> slot_state_r[fill_slot] != SLOT_CLOSED);

  a_read_write_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept && w_beat |-> fill_slot != i_beat_slot);

  // Isochronous write-backs first, over-budget ones last
  logic [NS-1:0] in_taken;
  logic [NS-1:0] in_older;
  logic [NS-1:0] in_up;
  logic [NS-1:0] in_down;
  int unsigned   in_wait   [NS];

  assign in_taken = accept ? in_gnt : '0;

  always_ff @(posedge i_clk) begin
    for (int unsigned slc = 0; slc < NS; slc++) begin
      if (!i_rst_n || !in_valid[slc] || in_taken[slc]) begin
        in_wait[slc] <= 0;
      end else begin
        in_wait[slc] <= in_wait[slc] + 1;
      end
    end
  end

  assign in_up   = in_iso & ~in_low;
  assign in_down = in_low & ~u_in_arb.aged_r;

  always_comb begin
    for (int unsigned slc = 0; slc < NS; slc++) begin
      in_older[slc] = in_valid[slc] && !in_up[slc] && (in_wait[slc] > in_wait[in_slice]);
    end
  end

  // Arbiter classes from the queue heads
  for (genvar slc = 0; slc < NS; slc++) begin : g_in_class
    a_in_class :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        in_valid[slc] |-> (u_in_arb.i_iso[slc] == in_head[slc].iso) &&
        (u_in_arb.i_low[slc] == i_wr_low[in_head[slc].part]));
  end

  a_in_low_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (in_gnt & in_down) != '0 |-> (in_valid & ~in_down) == '0);

  c_in_iso_before_older :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && ((in_gnt & in_up) != '0) && (in_older != '0));

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_check
    a_pend_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (slot_pend_r[slot] & ~slot_valid_r[slot]) == '0);

    a_free_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        slot_state_r[slot] == SLOT_FREE |-> slot_valid_r[slot] == '0);
  end

  for (genvar slc = 0; slc < NS; slc++) begin : g_wr_check
    a_wr_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wr_valid[slc] && !o_wr_ready[slc] ##1 $past(i_rst_n) |->
        i_wr_valid[slc] && $stable(i_wr[slc]));
  end
`endif

endmodule
