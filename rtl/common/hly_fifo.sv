// ============================================================================
// hly_fifo.sv : flop FIFO with optional bypass
// ============================================================================

module hly_fifo #(
    parameter type         T      = logic [7:0],
    parameter int unsigned DEPTH  = 2,
    parameter bit          BYPASS = 1'b0
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_push_valid,
    input  T                           i_push_data,
    output logic                       o_push_ready,
    output logic                       o_pop_valid,
    output T                           o_pop_data,
    input  logic                       i_pop_ready,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [CNT_W-1:0] cnt_t;

  T     storage_r  [DEPTH];
  ptr_t wr_ptr_r;
  ptr_t wr_ptr_nxt;
  ptr_t rd_ptr_r;
  ptr_t rd_ptr_nxt;
  cnt_t count_r;
  cnt_t count_nxt;

  T     head;
  logic empty;
  logic bypass_pop;
  logic store;
  logic unload;

  function automatic ptr_t ptr_inc(ptr_t ptr);
    if (DEPTH == 1) begin
      return '0;
    end
    if (ptr == ptr_t'(DEPTH - 1)) begin
      return '0;
    end
    return ptr + ptr_t'(1);
  endfunction

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  assign empty        = (count_r == '0);
  assign o_push_ready = (count_r != cnt_t'(DEPTH));

  // Head select within depth
  always_comb begin
    head = storage_r[0];
    for (int unsigned idx = 1; idx < DEPTH; idx++) begin
      if (rd_ptr_r == ptr_t'(idx)) begin
        head = storage_r[idx];
      end
    end
  end

  if (BYPASS) begin : g_bypass
    assign o_pop_valid = !empty || i_push_valid;
    assign o_pop_data  = empty ? i_push_data : head;
  end else begin : g_plain
    assign o_pop_valid = !empty;
    assign o_pop_data  = head;
  end

  // Bypass to the pop side
  assign bypass_pop = BYPASS && empty && i_push_valid && i_pop_ready;
  assign store      = i_push_valid && o_push_ready && !bypass_pop;
  assign unload     = !empty && i_pop_ready;

  // ==========================================================================
  // Pointers and count
  // ==========================================================================

  always_comb begin
    wr_ptr_nxt = store ? ptr_inc(wr_ptr_r) : wr_ptr_r;
    rd_ptr_nxt = unload ? ptr_inc(rd_ptr_r) : rd_ptr_r;
    count_nxt  = count_r;
    if (store && !unload) begin
      count_nxt = count_r + cnt_t'(1);
    end else if (!store && unload) begin
      count_nxt = count_r - cnt_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // Entry storage
  always_ff @(posedge i_clk) begin
    if (store) begin
      storage_r[wr_ptr_r] <= i_push_data;
    end
  end

  assign o_count = count_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 1)
    else $fatal(1, "hly_fifo: DEPTH must be at least 1");
  end

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= int'(DEPTH));

  a_ready_is_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_push_ready == (count_r < cnt_t'(DEPTH)));

  a_pointer_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(wr_ptr_r) < int'(DEPTH)) && (int'(rd_ptr_r) < int'(DEPTH)));

  a_pop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !empty && !i_pop_ready ##1 $past(i_rst_n) |-> o_pop_valid && $stable(o_pop_data));

  a_no_bypass_without_option :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) BYPASS || !bypass_pop);
`endif

endmodule
