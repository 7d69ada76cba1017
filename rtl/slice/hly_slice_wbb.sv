// ============================================================================
// hly_slice_wbb.sv : write-back buffer and memory writes
// ============================================================================

module hly_slice_wbb
  import hly_pkg::*;
  import hly_slice_pipe_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  age_t                    i_age_limit,
    input  logic        [PARTS-1:0] i_wr_low,
    input  wbb_put_t                i_put,
    input  line_t                   i_put_data,
    input  wbb_vec_t                i_pin_send,
    input  wbb_vec_t                i_pin_reuse,
    input  logic                    i_rd,
    input  wbb_id_t                 i_rd_id,
    output line_t                   o_rd_data,
    output wbb_vec_t                o_valid,
    output wbb_vec_t                o_flight,
    output wbb_vec_t                o_full,
    output mask_t                   o_mask        [WBB_ENTRIES],
    output la_t                     o_la          [WBB_ENTRIES],
    output logic        [  WBB_W:0] o_free_count,
    output logic                    o_mem_wr_valid,
    output hly_mem_wr_t             o_mem_wr,
    input  logic                    i_mem_wr_ready,
    input  logic                    i_wr_ack_valid,
    input  hly_wr_ack_t             i_wr_ack
);

  localparam int unsigned SEND_DEPTH = 2;
  localparam int unsigned SEND_W = $clog2(SEND_DEPTH + 1);

  wbb_vec_t                 valid_r;
  wbb_vec_t                 valid_nxt;
  wbb_vec_t                 flight_r;
  wbb_vec_t                 flight_nxt;
  wbb_vec_t                 older_valid_r;
  wbb_vec_t                 older_valid_nxt;
  wbb_id_t                  older_r         [WBB_ENTRIES];
  la_t                      la_r            [WBB_ENTRIES];
  mask_t                    mask_r          [WBB_ENTRIES];
  part_t                    part_r          [WBB_ENTRIES];
  wbb_vec_t                 iso_r;

  wbb_id_t                  new_id;
  wbb_id_t                  put_id;
  wbb_vec_t                 acked;
  logic                     older_live;

  wbb_vec_t                 send_req;
  wbb_vec_t                 low;
  wbb_vec_t                 send_gnt;
  wbb_id_t                  send_id;
  logic                     send_pick;
  logic                     send_rd1_r;
  logic                     send_rd2_r;
  wbb_id_t                  send_id1_r;
  wbb_id_t                  send_id2_r;
  hly_mem_wr_t              wr_out;
  logic                     send_room;
  logic        [SEND_W-1:0] wr_count;
  logic                     rf_re;
  wbb_id_t                  rf_raddr;
  line_t                    rf_rdata;

  // ==========================================================================
  // Free entry
  // ==========================================================================

  // An entry freed by its acknowledgement is not reused while a lookup that
  // matched it may still read its data.

  always_comb begin
    new_id       = '0;
    o_free_count = '0;
    for (int idx = WBB_ENTRIES - 1; idx >= 0; idx--) begin
      if (!valid_r[idx] && !i_pin_reuse[idx]) begin
        new_id = WBB_W'(idx);
      end
    end
    for (int unsigned idx = 0; idx < WBB_ENTRIES; idx++) begin
      o_free_count += (WBB_W + 1)'(!valid_r[idx] && !i_pin_reuse[idx]);
    end
  end

  assign put_id = i_put.merge ? i_put.target : new_id;

  always_comb begin
    acked = '0;
    if (i_wr_ack_valid) begin
      acked[i_wr_ack.id] = 1'b1;
    end
  end

  // Older entry still live
  assign older_live = i_put.older_valid && valid_r[i_put.older] && flight_r[i_put.older] &&
      !acked[i_put.older] && (la_r[i_put.older] == i_put.la);

  // ==========================================================================
  // Entries
  // ==========================================================================

  always_comb begin
    valid_nxt       = valid_r & ~acked;
    flight_nxt      = flight_r & ~acked;
    older_valid_nxt = older_valid_r;
    for (int unsigned idx = 0; idx < WBB_ENTRIES; idx++) begin
      if (i_wr_ack_valid && older_r[idx] == i_wr_ack.id) begin
        older_valid_nxt[idx] = 1'b0;
      end
    end
    if (send_pick) begin
      flight_nxt[send_id] = 1'b1;
    end
    if (i_put.valid && !i_put.merge) begin
      valid_nxt[new_id]       = 1'b1;
      flight_nxt[new_id]      = 1'b0;
      older_valid_nxt[new_id] = older_live;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r       <= '0;
      flight_r      <= '0;
      older_valid_r <= '0;
    end else begin
      valid_r       <= valid_nxt;
      flight_r      <= flight_nxt;
      older_valid_r <= older_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_put.valid) begin
      if (i_put.merge) begin
        mask_r[put_id] <= mask_r[put_id] | i_put.mask;
      end else begin
        mask_r[put_id]  <= i_put.mask;
        la_r[put_id]    <= i_put.la;
        older_r[put_id] <= i_put.older;
        part_r[put_id]  <= i_put.part;
        iso_r[put_id]   <= i_put.iso;
      end
    end
  end

  // ==========================================================================
  // Line data
  // ==========================================================================

  // Read port sharing
  assign rf_re    = i_rd || send_pick;
  assign rf_raddr = i_rd ? i_rd_id : send_id;

  hly_rf_1r1w #(
      .WIDTH   (LINE_W),
      .DEPTH   (WBB_ENTRIES),
      .READ_LAT(2)
  ) u_data (
      .i_clk  (i_clk),
      .i_re   (rf_re),
      .i_raddr(rf_raddr),
      .o_rdata(rf_rdata),
      .i_we   (i_put.valid),
      .i_waddr(put_id),
      .i_wdata(i_put_data),
      .i_wmask(bit_mask(i_put.mask))
  );

  assign o_rd_data = rf_rdata;

  // ==========================================================================
  // Sender
  // ==========================================================================

  always_comb begin
    for (int unsigned idx = 0; idx < WBB_ENTRIES; idx++) begin
      send_req[idx] = valid_r[idx] && !flight_r[idx] && !older_valid_r[idx] && !i_pin_send[idx];
      low[idx]      = i_wr_low[part_r[idx]];
    end
  end

  hly_arb #(
      .N(WBB_ENTRIES)
  ) u_send_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (send_req),
      .i_iso      (iso_r),
      .i_low      (low),
      .i_age_limit(i_age_limit),
      .i_take     (send_pick),
      .o_gnt      (send_gnt),
      .o_gnt_idx  (send_id)
  );

  // A line is picked only while its write has room in the output queue,
  // counting the two read cycles, so the queue never refuses a push
  assign send_pick = (send_gnt != '0) && !i_rd &&
      (SEND_W'(send_rd1_r) + SEND_W'(send_rd2_r) + wr_count < SEND_W'(SEND_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      send_rd1_r <= 1'b0;
      send_rd2_r <= 1'b0;
    end else begin
      send_rd1_r <= send_pick;
      send_rd2_r <= send_rd1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    send_id1_r <= send_id;
    send_id2_r <= send_id1_r;
  end

  always_comb begin
    wr_out.la   = la_r[send_id2_r];
    wr_out.id   = send_id2_r;
    wr_out.data = rf_rdata;
    wr_out.mask = mask_r[send_id2_r];
    wr_out.part = part_r[send_id2_r];
    wr_out.iso  = iso_r[send_id2_r];
  end

  hly_fifo #(
      .T     (hly_mem_wr_t),
      .DEPTH (SEND_DEPTH),
      .BYPASS(1'b0)
  ) u_send_q (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(send_rd2_r),
      .i_push_data (wr_out),
      .o_push_ready(send_room),
      .o_pop_valid (o_mem_wr_valid),
      .o_pop_data  (o_mem_wr),
      .i_pop_ready (i_mem_wr_ready),
      .o_count     (wr_count)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_valid  = valid_r;
  assign o_flight = flight_r;

  always_comb begin
    for (int unsigned idx = 0; idx < WBB_ENTRIES; idx++) begin
      o_full[idx] = (mask_r[idx] == '1);
      o_mask[idx] = mask_r[idx];
      o_la[idx]   = la_r[idx];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_ack_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_ack_valid |-> valid_r[i_wr_ack.id] && flight_r[i_wr_ack.id]);

  a_put_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_put.valid && !i_put.merge |-> !valid_r[new_id] && !i_pin_reuse[new_id]);

  a_merge_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_put.valid && i_put.merge |-> valid_r[i_put.target] && !flight_r[i_put.target] &&
      (la_r[i_put.target] == i_put.la));

  a_send_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send_rd2_r |-> send_room);

  a_mem_wr_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_wr_valid && !i_mem_wr_ready ##1 $past(i_rst_n) |-> o_mem_wr_valid && $stable(o_mem_wr));

  // Arbiter classes from the entries
  for (genvar idx = 0; idx < WBB_ENTRIES; idx++) begin : g_arb_class
    a_arb_class :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[idx] |-> (u_send_arb.i_iso[idx] == iso_r[idx]) &&
        (u_send_arb.i_low[idx] == i_wr_low[part_r[idx]]));
  end

  a_send_low_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (send_req & ~low) != '0 |-> !low[send_id] || u_send_arb.aged_r[send_id]);

  c_send_iso_passes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      send_pick && iso_r[send_id] && (send_req & ~iso_r) != '0);

  // Entries per line
  for (genvar idx_a = 0; idx_a < WBB_ENTRIES; idx_a++) begin : g_line_pairs
    for (genvar idx_b = idx_a + 1; idx_b < WBB_ENTRIES; idx_b++) begin : g_pair
      a_one_flight_per_line :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(valid_r[idx_a] && valid_r[idx_b] && flight_r[idx_a] && flight_r[idx_b] &&
            la_r[idx_a] == la_r[idx_b]));
      a_one_waiting_per_line :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(valid_r[idx_a] && valid_r[idx_b] && !flight_r[idx_a] && !flight_r[idx_b] &&
            la_r[idx_a] == la_r[idx_b]));
    end
  end
`endif

endmodule
