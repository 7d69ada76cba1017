// ============================================================================
// hly_stash_retire.sv : stash slots, acknowledgements, records and retirement
// ============================================================================

module hly_stash_retire
  import hly_pkg::*;
  import hly_stash_rec_pkg::*;
#(
    parameter int unsigned PORT      = 0,
    parameter int unsigned REC_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Slot allocation
    output logic            o_alloc_ready,
    output slot_t           o_alloc_slot,
    input  logic            i_alloc_valid,
    input  hly_rec_fields_t i_alloc_rec,
    input  hly_retire_t     i_alloc_ret,

    // Crossbar acknowledgements, no ready
    input logic     i_rsp_valid,
    input hly_ack_t i_rsp,

    // Record requests
    output logic     o_rec_valid,
    output hly_req_t o_rec,
    input  logic     i_rec_ready,

    // Retirement, no ready
    output logic        o_retire_valid,
    output hly_retire_t o_retire
);

  typedef struct packed {
    slot_t           slot;
    hly_rec_fields_t fields;
  } rec_entry_t;

  // ==========================================================================
  // Slot state
  // ==========================================================================

  slot_ptr_t                         alloc_ptr_r;
  slot_ptr_t                         rec_ptr_r;
  slot_ptr_t                         ret_ptr_r;
  logic            [STASH_SLOTS-1:0] live_r;
  logic            [STASH_SLOTS-1:0] sent_r;
  logic            [STASH_SLOTS-1:0] done_r;
  burst_lines_t    [STASH_SLOTS-1:0] acks_r;
  hly_retire_t     [STASH_SLOTS-1:0] info_r;

  slot_t                             alloc_slot;
  slot_t                             rec_slot;
  slot_t                             ret_slot;
  logic                              alloc;
  logic                              rec_issue;
  logic                              retire;
  logic                              rec_credit;
  burst_lines_t                      rec_need;
  slot_ptr_t                         used_now;
  logic                              full_nxt;
  logic                              full_r;

  logic                              ack_valid_r;
  slot_t                             ack_slot_r;

  logic                              rd_valid_r;
  slot_t                             rd_slot_r;
  hly_rec_fields_t                   rd_fields;

  logic                              retire_valid_r;
  hly_retire_t                       retire_r;

  rec_entry_t                        fifo_head;
  logic                              fifo_pop;

  assign alloc_slot = alloc_ptr_r[STASH_SLOT_W-1:0];
  assign rec_slot   = rec_ptr_r[STASH_SLOT_W-1:0];
  assign ret_slot   = ret_ptr_r[STASH_SLOT_W-1:0];

  // Registered full flag
  //
  // The ready leaves a flop, because the ring manager's decision reads it in
  // the same cycle. The flag is exact: slots are taken only by alloc and freed
  // only by retire, and both are known here one cycle ahead.
  assign used_now   = alloc_ptr_r - ret_ptr_r;
  assign full_nxt   = !retire && (used_now == slot_ptr_t'(STASH_SLOTS)
                                  || (used_now == slot_ptr_t'(STASH_SLOTS - 1) && alloc));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= 1'b0;
    end else begin
      full_r <= full_nxt;
    end
  end

  assign o_alloc_ready = !full_r;
  assign o_alloc_slot  = alloc_slot;
  assign alloc         = i_alloc_valid && o_alloc_ready;

  // ==========================================================================
  // Acknowledgements
  // ==========================================================================

  // Taken into a register first, so the count update has a whole cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_valid_r <= 1'b0;
    end else begin
      ack_valid_r <= i_rsp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    ack_slot_r <= i_rsp.tag[STASH_SLOT_W-1:0];
  end

  // ==========================================================================
  // Record pick
  // ==========================================================================

  // A slot sends its record when every stored line is acknowledged. A dropped
  // burst needs no acknowledgement, so its record can leave at once.
  assign rec_need  = info_r[rec_slot].stored ? info_r[rec_slot].lines : '0;
  assign rec_issue = (rec_ptr_r != alloc_ptr_r) && (acks_r[rec_slot] == rec_need) && rec_credit;

  hly_credit #(
      .MAX(REC_DEPTH)
  ) u_rec_credit (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_take (rec_issue),
      .i_give (fifo_pop),
      .o_avail(rec_credit),
      .o_count()
  );

  // ==========================================================================
  // Retirement at the oldest slot
  // ==========================================================================

  assign retire = (ret_ptr_r != alloc_ptr_r) && done_r[ret_slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_valid_r <= 1'b0;
    end else begin
      retire_valid_r <= retire;
    end
  end

  always_ff @(posedge i_clk) begin
    retire_r <= info_r[ret_slot];
  end

  assign o_retire_valid = retire_valid_r;
  assign o_retire       = retire_r;

  // ==========================================================================
  // Slot table update
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_ptr_r <= '0;
      rec_ptr_r   <= '0;
      ret_ptr_r   <= '0;
      live_r      <= '0;
      sent_r      <= '0;
      done_r      <= '0;
      acks_r      <= '0;
    end else begin
      if (ack_valid_r) begin
        if (sent_r[ack_slot_r]) begin
          done_r[ack_slot_r] <= 1'b1;
        end else begin
          acks_r[ack_slot_r] <= acks_r[ack_slot_r] + burst_lines_t'(1);
        end
      end
      if (rec_issue) begin
        sent_r[rec_slot] <= 1'b1;
        rec_ptr_r        <= rec_ptr_r + slot_ptr_t'(1);
      end
      if (retire) begin
        live_r[ret_slot] <= 1'b0;
        ret_ptr_r        <= ret_ptr_r + slot_ptr_t'(1);
      end

      // An allocated slot has no request open, so nothing above touches it
      if (alloc) begin
        live_r[alloc_slot] <= 1'b1;
        sent_r[alloc_slot] <= 1'b0;
        done_r[alloc_slot] <= 1'b0;
        acks_r[alloc_slot] <= '0;
        alloc_ptr_r        <= alloc_ptr_r + slot_ptr_t'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc) begin
      info_r[alloc_slot] <= i_alloc_ret;
    end
  end

  // ==========================================================================
  // Record fields and queue
  // ==========================================================================

  hly_rf_1r1w #(
      .WIDTH   ($bits(hly_rec_fields_t)),
      .DEPTH   (STASH_SLOTS),
      .READ_LAT(1)
  ) u_fields_rf (
      .i_clk  (i_clk),
      .i_re   (rec_issue),
      .i_raddr(rec_slot),
      .o_rdata(rd_fields),
      .i_we   (alloc),
      .i_waddr(alloc_slot),
      .i_wdata(i_alloc_rec),
      .i_wmask('1)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= rec_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_slot_r <= rec_slot;
  end

  // The credit keeps the queue from overflowing, so its push ready is unused
  hly_fifo #(
      .T     (rec_entry_t),
      .DEPTH (REC_DEPTH),
      .BYPASS(1'b0)
  ) u_rec_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(rd_valid_r),
      .i_push_data ('{slot: rd_slot_r, fields: rd_fields}),
      .o_push_ready(),
      .o_pop_valid (o_rec_valid),
      .o_pop_data  (fifo_head),
      .i_pop_ready (i_rec_ready),
      .o_count     ()
  );

  assign fifo_pop = o_rec_valid && i_rec_ready;

  always_comb begin
    o_rec      = '0;
    o_rec.src  = src_t'(SRC_STASH + PORT);
    o_rec.tag  = tag_t'(fifo_head.slot);
    o_rec.op   = OP_WRITE;
    o_rec.la   = fifo_head.fields.rec_la;
    o_rec.mask = '1;
    o_rec.data = record_line(fifo_head.fields.body);
    o_rec.part = fifo_head.fields.rec_part;
    o_rec.nt   = 1'b0;
    o_rec.iso  = 1'b0;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  slot_ptr_t used;
  assign used = alloc_ptr_r - ret_ptr_r;

  a_full_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) full_r == (used == slot_ptr_t'(STASH_SLOTS)));

  a_slot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(used) <= STASH_SLOTS);

  a_pointer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_ptr_t'(rec_ptr_r - ret_ptr_r) <= used);

  a_live_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(live_r) == int'(used));

  a_alloc_only_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> !live_r[alloc_slot]);

  a_alloc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid && !o_alloc_ready ##1 $past(i_rst_n) |-> i_alloc_valid);

  a_ack_to_live_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rsp_valid |-> live_r[i_rsp.tag[STASH_SLOT_W-1:0]] && i_rsp.tag < tag_t'(STASH_SLOTS));

  a_ack_within_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ack_valid_r && !sent_r[ack_slot_r] |->
      info_r[ack_slot_r].stored && acks_r[ack_slot_r] < info_r[ack_slot_r].lines);

  a_one_record_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ack_valid_r && sent_r[ack_slot_r] |-> !done_r[ack_slot_r]);

  a_record_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_issue |-> !sent_r[rec_slot] && live_r[rec_slot]);

  a_retire_after_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire |-> sent_r[ret_slot] && live_r[ret_slot]);

  a_rec_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_valid_r |-> u_rec_fifo.o_push_ready);

  a_rec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_valid && !i_rec_ready ##1 $past(i_rst_n) |-> o_rec_valid && $stable(
      o_rec
  ));

  // Retirements against record acknowledgements
  int unsigned record_acks;
  int unsigned retirements;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_acks <= 0;
      retirements <= 0;
    end else begin
      record_acks <= record_acks + 32'(ack_valid_r && sent_r[ack_slot_r]);
      retirements <= retirements + 32'(retire);
    end
  end

  a_retire_per_record_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retirements <= record_acks);
`endif

endmodule
