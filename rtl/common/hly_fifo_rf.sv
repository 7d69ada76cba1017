// ============================================================================
// hly_fifo_rf.sv : FIFO held in a 1R1W register file
// ============================================================================

module hly_fifo_rf #(
    parameter type         T     = logic [7:0],
    parameter int unsigned DEPTH = 8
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

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [CNT_W-1:0] cnt_t;

  ptr_t wr_ptr_r;
  ptr_t rd_ptr_r;
  cnt_t count_r;
  cnt_t count_nxt;
  cnt_t stored_r;
  cnt_t stored_nxt;
  logic head_valid_r;

  logic push;
  logic pop;
  logic read;

  function automatic ptr_t ptr_inc(ptr_t ptr);
    if (ptr == ptr_t'(DEPTH - 1)) begin
      return '0;
    end
    return ptr + ptr_t'(1);
  endfunction

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  // The head is the register file's own read register. An entry written in cycle t
  // can be read in t+1, so a queue needs three entries to pass one a cycle.
  assign o_push_ready = (count_r != cnt_t'(DEPTH));
  assign push         = i_push_valid && o_push_ready;
  assign pop          = head_valid_r && i_pop_ready;
  assign read         = (stored_r != '0) && (!head_valid_r || i_pop_ready);
  assign o_pop_valid  = head_valid_r;
  assign o_count      = count_r;

  // ==========================================================================
  // Pointers and counts
  // ==========================================================================

  // Entries counted and stored
  always_comb begin
    count_nxt  = count_r;
    stored_nxt = stored_r;
    if (push && !pop) begin
      count_nxt = count_r + cnt_t'(1);
    end else if (!push && pop) begin
      count_nxt = count_r - cnt_t'(1);
    end
    if (push && !read) begin
      stored_nxt = stored_r + cnt_t'(1);
    end else if (!push && read) begin
      stored_nxt = stored_r - cnt_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      rd_ptr_r     <= '0;
      count_r      <= '0;
      stored_r     <= '0;
      head_valid_r <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_r <= ptr_inc(wr_ptr_r);
      end
      if (read) begin
        rd_ptr_r <= ptr_inc(rd_ptr_r);
      end
      count_r      <= count_nxt;
      stored_r     <= stored_nxt;
      head_valid_r <= read || (head_valid_r && !i_pop_ready);
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================

  hly_rf_1r1w #(
      .WIDTH   ($bits(T)),
      .DEPTH   (DEPTH),
      .READ_LAT(1)
  ) u_rf (
      .i_clk  (i_clk),
      .i_re   (read),
      .i_raddr(rd_ptr_r),
      .o_rdata(o_pop_data),
      .i_we   (push),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_push_data),
      .i_wmask('1)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $fatal(1, "hly_fifo_rf: DEPTH must be at least 2");
  end

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= int'(DEPTH));

  a_count_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) == int'(stored_r) + int'(head_valid_r));

  a_pointer_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ptr_t'((int'(rd_ptr_r) + int'(stored_r)) % int'(DEPTH)) == wr_ptr_r);

  a_pointer_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(wr_ptr_r) < int'(DEPTH)) && (int'(rd_ptr_r) < int'(DEPTH)));

  a_pop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pop_valid && !i_pop_ready ##1 $past(i_rst_n) |-> o_pop_valid && $stable(o_pop_data));
`endif

endmodule
