// ============================================================================
// hly_mem_wr_err.sv : write error log of the memory port
// ============================================================================

module hly_mem_wr_err
  import hly_pkg::*;
  import hly_mem_pkg::*;
#(
    parameter  int unsigned PORT_ID  = 0,
    parameter  int unsigned NS       = 4,
    parameter  int unsigned UNC_ERRS = 4,
    localparam int unsigned SL_W     = (NS > 1) ? $clog2(NS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Failed write-back B
    input logic                   i_wb_fail,
    input logic     [WR_ID_W-1:0] i_wb_id,
    input pos_vec_t               i_wb_lines,

    // Failed uncached write B
    input  logic                              i_unc_fail,
    input  hly_err_t                          i_unc_err,
    output logic     [$clog2(UNC_ERRS+1)-1:0] o_unc_count,

    // Line being logged
    output logic   [WR_ID_W-1:0] o_log_id,
    output pos_t                 o_log_pos,
    input  logic   [   SL_W-1:0] i_log_slice,
    input  block_t               i_log_block,

    // Write ID release
    output logic                  o_log_free,
    output logic [MEM_WR_IDS-1:0] o_log_busy,

    output logic     o_err_valid,
    input  logic     i_err_ready,
    output hly_err_t o_err
);

  // Failed burst keeps its ID
  logic     [MEM_WR_IDS-1:0][BLOCK_LINES-1:0] log_pend_r;
  logic     [MEM_WR_IDS-1:0][BLOCK_LINES-1:0] log_pend_nxt;
  logic     [   WR_ID_W-1:0]                  log_id;
  pos_t                                       log_pos;
  logic                                       log_any;
  logic                                       log_take;
  logic                                       log_last;
  logic                                       unc_err_valid;
  logic                                       unc_err_room;
  hly_err_t                                   unc_err_head;
  logic                                       unc_err_take;
  logic                                       err_load;
  logic                                       err_valid_r;
  hly_err_t                                   err_r;

  // ==========================================================================
  // Lines of failed bursts
  // ==========================================================================

  always_comb begin
    log_id  = '0;
    log_any = 1'b0;
    for (int idx = MEM_WR_IDS - 1; idx >= 0; idx--) begin
      if (log_pend_r[idx] != '0) begin
        log_id  = WR_ID_W'(idx);
        log_any = 1'b1;
      end
    end
  end

  assign log_pos  = first_pos(log_pend_r[log_id]);
  assign log_last = (log_pend_r[log_id] & ~(pos_vec_t'(1) << log_pos)) == '0;

  always_comb begin
    log_pend_nxt = log_pend_r;
    if (log_take) begin
      log_pend_nxt[log_id][log_pos] = 1'b0;
    end
    if (i_wb_fail) begin
      log_pend_nxt[i_wb_id] = i_wb_lines;
    end
  end

  always_comb begin
    for (int unsigned idx = 0; idx < MEM_WR_IDS; idx++) begin
      o_log_busy[idx] = (log_pend_r[idx] != '0);
    end
  end

  assign o_log_id   = log_id;
  assign o_log_pos  = log_pos;
  assign o_log_free = log_take && log_last;

  // ==========================================================================
  // Uncached write errors
  // ==========================================================================

  hly_fifo #(
      .T     (hly_err_t),
      .DEPTH (UNC_ERRS),
      .BYPASS(1'b1)
  ) u_unc_err_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_unc_fail),
      .i_push_data (i_unc_err),
      .o_push_ready(unc_err_room),
      .o_pop_valid (unc_err_valid),
      .o_pop_data  (unc_err_head),
      .i_pop_ready (unc_err_take),
      .o_count     (o_unc_count)
  );

  // ==========================================================================
  // Output register, uncached errors first
  // ==========================================================================

  assign err_load     = !err_valid_r || i_err_ready;
  assign unc_err_take = err_load && unc_err_valid;
  assign log_take     = err_load && !unc_err_valid && log_any;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_pend_r  <= '0;
      err_valid_r <= 1'b0;
    end else begin
      log_pend_r <= log_pend_nxt;
      if (err_load) begin
        err_valid_r <= unc_err_valid || log_any;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (unc_err_take) begin
      err_r <= unc_err_head;
    end else if (log_take) begin
      err_r.cause <= ERR_MEM_WR;
      err_r.src   <= ERR_SRC_W'(ERR_SRC_SLICE + PORT_ID * NS) + ERR_SRC_W'(i_log_slice);
      err_r.addr  <= {i_log_block, log_pos, {LINE_OFF_W{1'b0}}};
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err       = err_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_err_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err_valid && !i_err_ready ##1 $past(i_rst_n) |-> o_err_valid && $stable(o_err));

  a_unc_err_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_unc_fail |-> unc_err_room);

  a_fail_not_logging :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_fail |-> log_pend_r[i_wb_id] == '0);
`endif

endmodule
