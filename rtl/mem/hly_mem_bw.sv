// ============================================================================
// hly_mem_bw.sv : memory bandwidth regulator of one memory port
// ============================================================================

module hly_mem_bw
  import hly_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input hly_bw_cfg_t [PARTS-1:0] i_bw,
    input logic                    i_commit_pending,

    // Lines at their handshakes, one bit per partition
    input logic [PARTS-1:0] i_rd_charge,
    input logic [PARTS-1:0] i_aw_charge,
    input logic [PARTS-1:0] i_w_charge,

    output hly_bw_vec_t o_vec,
    output hly_bw_evt_t o_evt
);

  logic        [PARTS-1:0] rd_over;
  logic        [PARTS-1:0] wr_over;
  logic        [PARTS-1:0] hard_mode;
  logic        [PARTS-1:0] soft_mode;
  hly_bw_vec_t             vec_r;
  hly_bw_vec_t             vec_nxt;

  // ==========================================================================
  // Buckets
  // ==========================================================================

  for (genvar part = 0; part < PARTS; part++) begin : g_part
    hly_mem_bw_bucket #(
        .CHARGES(1)
    ) u_rd_bucket (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_rate  (i_bw[part].rate),
        .i_burst (i_bw[part].burst),
        .i_charge(i_rd_charge[part]),
        .o_over  (rd_over[part]),
        .o_count (),
        .o_lines (o_evt.rd[part])
    );

    hly_mem_bw_bucket #(
        .CHARGES(2)
    ) u_wr_bucket (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_rate  (i_bw[part].rate),
        .i_burst (i_bw[part].burst),
        .i_charge({i_aw_charge[part], i_w_charge[part]}),
        .o_over  (wr_over[part]),
        .o_count (),
        .o_lines (o_evt.wr[part])
    );

    assign hard_mode[part] = (i_bw[part].mode == BW_HARD);
    assign soft_mode[part] = (i_bw[part].mode == BW_SOFT);
  end

  // ==========================================================================
  // Hold and rank vectors
  // ==========================================================================

  always_comb begin
    vec_nxt.rd_hold = rd_over & hard_mode & {PARTS{!i_commit_pending}};
    vec_nxt.rd_low  = rd_over & (soft_mode | (hard_mode & {PARTS{i_commit_pending}}));
    vec_nxt.wr_low  = wr_over & (soft_mode | hard_mode);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vec_r <= '0;
    end else begin
      vec_r <= vec_nxt;
    end
  end

  assign o_vec = vec_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar part = 0; part < PARTS; part++) begin : g_part_check
    a_hold_or_low :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(vec_r.rd_hold[part] && vec_r.rd_low[part]));

    a_hold_hard :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $past(i_rst_n) && vec_r.rd_hold[part] |-> $past(hard_mode[part] && !i_commit_pending));

    a_rd_over_budget :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $past(i_rst_n) && (vec_r.rd_hold[part] || vec_r.rd_low[part]) |-> $past(rd_over[part]));

    a_wr_over_budget :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $past(i_rst_n) && vec_r.wr_low[part] |-> $past(wr_over[part]));

    // Off mode only counts
    a_off_counts_only :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $past(i_rst_n) && $past(!hard_mode[part] && !soft_mode[part])
        |-> !vec_r.rd_hold[part] && !vec_r.rd_low[part] && !vec_r.wr_low[part]);

    a_hold_when_over :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $past(i_rst_n) && $past(hard_mode[part] && rd_over[part] && !i_commit_pending) |->
        vec_r.rd_hold[part]);

    a_low_when_over :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $past(i_rst_n) && $past(soft_mode[part] && rd_over[part]) |-> vec_r.rd_low[part]);
  end
`endif

endmodule
