// ============================================================================
// hly_host_rob.sv : read reorder buffer and R channel
// ============================================================================

module hly_host_rob
  import hly_pkg::*;
  import hly_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Slot allocation by the split
    input  logic  i_alloc_valid,
    input  slot_t i_alloc_slot,
    input  logic  i_alloc_uncached,
    output logic  o_slot_free,

    // Line and uncached responses
    input logic         i_rsp_valid,
    input hly_rsp_t     i_rsp,
    input logic         i_unc_rsp_valid,
    input hly_unc_rsp_t i_unc_rsp,

    // Reads in AR order
    input  logic           i_rtxn_valid,
    input  hly_host_rtxn_t i_rtxn,
    output logic           o_rtxn_pop,

    // AXI R
    output logic                      o_rvalid,
    input  logic                      i_rready,
    output axi_id_t                   o_rid,
    output logic    [HOST_DATA_W-1:0] o_rdata,
    output logic    [            1:0] o_rresp,
    output logic                      o_rlast,

    // Read finished, for the window counts
    output logic     o_done_valid,
    output win_idx_t o_done_win
);

  localparam int unsigned LINE_DEPTH = 3;
  localparam int unsigned LINE_CNT_W = $clog2(LINE_DEPTH + 1);

  // ==========================================================================
  // Slot state
  // ==========================================================================

  logic  [ROB_LINES-1:0]      done_r;
  logic  [ROB_LINES-1:0]      done_nxt;
  logic  [ROB_LINES-1:0]      uncached_r;
  logic  [ROB_LINES-1:0][1:0] resp_r;

  logic                       line_rsp;
  logic                       line_push_ready;
  slot_t                      line_slot;
  logic                       piece_rsp;
  slot_t                      piece_slot;
  logic  [          1:0]      line_resp;

  logic                       unused_rsp;
  assign unused_rsp = ^{i_rsp.src, line_push_ready};

  assign line_rsp   = i_rsp_valid && !i_rsp.tag[TAG_WRITE];
  assign line_slot  = i_rsp.tag[SLOT_W-1:0];
  assign piece_rsp  = i_unc_rsp_valid && !i_unc_rsp.write;
  assign piece_slot = i_unc_rsp.tag[SLOT_W-1:0];
  assign line_resp  = i_rsp.err ? RESP_SLVERR : RESP_OKAY;

  // ==========================================================================
  // Data storage
  // ==========================================================================

  // Line and uncached responses can land in the same cycle and neither waits,
  // so each gets its own register file under the same slot numbers.
  logic  read;
  slot_t drain_r;
  line_t line_rdata;
  line_t piece_rdata;

  hly_rf_1r1w #(
      .WIDTH   (LINE_W),
      .DEPTH   (ROB_LINES),
      .READ_LAT(1)
  ) u_line_rf (
      .i_clk  (i_clk),
      .i_re   (read && !uncached_r[drain_r]),
      .i_raddr(drain_r),
      .o_rdata(line_rdata),
      .i_we   (line_rsp),
      .i_waddr(line_slot),
      .i_wdata(i_rsp.data),
      .i_wmask('1)
  );

  hly_rf_1r1w #(
      .WIDTH   (LINE_W),
      .DEPTH   (ROB_LINES),
      .READ_LAT(1)
  ) u_piece_rf (
      .i_clk  (i_clk),
      .i_re   (read && uncached_r[drain_r]),
      .i_raddr(drain_r),
      .o_rdata(piece_rdata),
      .i_we   (piece_rsp),
      .i_waddr(piece_slot),
      .i_wdata(i_unc_rsp.data),
      .i_wmask('1)
  );

  // ==========================================================================
  // Drain in slot order
  // ==========================================================================

  logic                            inflight_r;
  logic                            inflight_uncached_r;
  logic           [           1:0] inflight_resp_r;
  logic                            bypass;
  logic                            bypass_line;
  logic                            space;
  logic           [LINE_CNT_W-1:0] line_count;

  logic                            line_push;
  hly_host_line_t                  line_in;
  logic                            line_valid;
  hly_host_line_t                  line_head;
  logic                            line_pop;

  assign space = ({1'b0, line_count} + (LINE_CNT_W + 1)'(inflight_r)) < (LINE_CNT_W + 1)'(LINE_DEPTH);
  assign read = done_r[drain_r] && space;

  // A response for the slot at the head skips the register file
  assign bypass_line = line_rsp && (line_slot == drain_r);
  assign bypass = !done_r[drain_r] && !inflight_r && space &&
                  (bypass_line || (piece_rsp && (piece_slot == drain_r)));

  assign o_slot_free = read || bypass;

  always_comb begin
    line_push = inflight_r || bypass;
    if (inflight_r) begin
      line_in.data = inflight_uncached_r ? piece_rdata : line_rdata;
      line_in.resp = inflight_resp_r;
    end else if (bypass_line) begin
      line_in.data = i_rsp.data;
      line_in.resp = line_resp;
    end else begin
      line_in.data = i_unc_rsp.data;
      line_in.resp = i_unc_rsp.resp;
    end
  end

  always_comb begin
    done_nxt = done_r;
    if (read) begin
      done_nxt[drain_r] = 1'b0;
    end
    if (line_rsp && !(bypass && bypass_line)) begin
      done_nxt[line_slot] = 1'b1;
    end
    if (piece_rsp && !(bypass && !bypass_line)) begin
      done_nxt[piece_slot] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r     <= '0;
      drain_r    <= '0;
      inflight_r <= 1'b0;
    end else begin
      done_r     <= done_nxt;
      drain_r    <= (read || bypass) ? drain_r + slot_t'(1) : drain_r;
      inflight_r <= read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      uncached_r[i_alloc_slot] <= i_alloc_uncached;
    end
    if (line_rsp) begin
      resp_r[line_slot] <= line_resp;
    end
    if (piece_rsp) begin
      resp_r[piece_slot] <= i_unc_rsp.resp;
    end
    if (read) begin
      inflight_uncached_r <= uncached_r[drain_r];
      inflight_resp_r     <= resp_r[drain_r];
    end
  end

  hly_fifo #(
      .T     (hly_host_line_t),
      .DEPTH (LINE_DEPTH),
      .BYPASS(1'b1)
  ) u_line_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(line_push),
      .i_push_data (line_in),
      .o_push_ready(line_push_ready),
      .o_pop_valid (line_valid),
      .o_pop_data  (line_head),
      .i_pop_ready (line_pop),
      .o_count     (line_count)
  );

  // ==========================================================================
  // R beats
  // ==========================================================================

  logic            beat_act_r;
  logic            beat_act_nxt;
  page_off_t       beat_addr_r;
  logic      [7:0] beat_idx_r;

  page_off_t       addr;
  page_off_t       addr_next;
  logic      [7:0] idx;
  logic            last_beat;
  logic            line_end;
  logic            need_line;
  logic            fire;

  logic            rvalid_r;
  logic            rvalid_nxt;
  logic            rhit_r;
  win_idx_t        rwin_r;

  assign addr = beat_act_r ? beat_addr_r : i_rtxn.addr;
  assign idx = beat_act_r ? beat_idx_r : 8'd0;
  assign last_beat = (idx == i_rtxn.len);
  assign addr_next = next_beat_addr(addr, i_rtxn.size, i_rtxn.burst, i_rtxn.len);
  assign line_end  = (i_rtxn.burst == BURST_FIXED) || last_beat ||
                     (addr_next[PAGE_OFF_W-1:LINE_OFF_W] != addr[PAGE_OFF_W-1:LINE_OFF_W]);
  assign need_line = (i_rtxn.err == RESP_OKAY);

  assign fire = i_rtxn_valid && (!need_line || line_valid) && (!rvalid_r || i_rready);
  assign line_pop = fire && need_line && line_end;
  assign o_rtxn_pop = fire && last_beat;

  assign beat_act_nxt = fire ? !last_beat : beat_act_r;
  assign rvalid_nxt = fire || (rvalid_r && !i_rready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_act_r <= 1'b0;
      rvalid_r   <= 1'b0;
    end else begin
      beat_act_r <= beat_act_nxt;
      rvalid_r   <= rvalid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire) begin
      beat_addr_r <= addr_next;
      beat_idx_r <= idx + 8'd1;
      o_rid <= i_rtxn.id;
      o_rdata     <= addr[LINE_OFF_W-1] ? line_head.data[LINE_W-1:HOST_DATA_W]
                                        : line_head.data[HOST_DATA_W-1:0];
      o_rresp <= need_line ? line_head.resp : i_rtxn.err;
      o_rlast <= last_beat;
      rhit_r <= i_rtxn.hit;
      rwin_r <= i_rtxn.win;
    end
  end

  assign o_rvalid     = rvalid_r;
  assign o_done_valid = rvalid_r && i_rready && o_rlast && rhit_r;
  assign o_done_win   = rwin_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Slots waiting for their response, to catch responses nobody asked for
  logic [ROB_LINES-1:0] owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      if (line_rsp) begin
        owed_r[line_slot] <= 1'b0;
      end
      if (piece_rsp) begin
        owed_r[piece_slot] <= 1'b0;
      end
      if (i_alloc_valid) begin
        owed_r[i_alloc_slot] <= 1'b1;
      end
    end
  end

  a_line_rsp_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      line_rsp |-> owed_r[line_slot] && !uncached_r[line_slot]);

  a_piece_rsp_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      piece_rsp |-> owed_r[piece_slot] && uncached_r[piece_slot]);

  a_alloc_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !owed_r[i_alloc_slot]);

  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rvalid && !i_rready |=> o_rvalid && $stable(
      {o_rid, o_rdata, o_rresp, o_rlast}
  ));

  a_line_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_rsp |-> !done_r[line_slot]);

  a_piece_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) piece_rsp |-> !done_r[piece_slot]);

  a_rsp_slots_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      line_rsp && piece_rsp |-> line_slot != piece_slot);

  a_line_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_push |-> line_count < LINE_CNT_W'(LINE_DEPTH));

  a_alloc_not_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !done_r[i_alloc_slot]);

  a_line_pop_has_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_pop |-> line_valid);
`endif

endmodule
