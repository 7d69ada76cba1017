// ============================================================================
// hly_regs_errlog.sv : first-error log, error count and cause bits
// ============================================================================

module hly_regs_errlog
  import hly_pkg::*;
  import hly_regs_pkg::*;
#(
    parameter int unsigned N_ERR = 16
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic     [      N_ERR-1:0] i_err_valid,
    input  hly_err_t [      N_ERR-1:0] i_err,
    input  logic                       i_clear,
    output logic                       o_log_valid,
    output hly_err_t                   o_log,
    output logic     [ERR_COUNT_W-1:0] o_count,
    output logic                       o_overflow,
    output logic     [ ERR_CAUSES-1:0] o_cause_set
);

  localparam int unsigned NUM_W = $clog2(N_ERR + 1);

  typedef logic [ERR_COUNT_W-1:0] count_t;

  // Input stage
  logic     [    N_ERR-1:0] valid_r;
  hly_err_t [    N_ERR-1:0] err_r;

  // Log contents
  logic                     log_valid_r;
  logic                     log_valid_nxt;
  hly_err_t                 log_r;
  hly_err_t                 log_nxt;
  count_t                   count_r;
  count_t                   count_nxt;
  logic                     overflow_r;
  logic                     overflow_nxt;

  logic     [    N_ERR-1:0] logged;
  logic     [    N_ERR-1:0] first;
  hly_err_t                 first_err;
  logic     [    NUM_W-1:0] num;
  logic     [ERR_COUNT_W:0] sum;

  // Count stage
  logic                     any_r;
  hly_err_t                 first_err_r;
  logic     [    NUM_W-1:0] num_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= i_err_valid;
    end
    err_r <= i_err;
  end

  // ==========================================================================
  // Errors of this cycle
  // ==========================================================================

  // Corrected errors only set their cause bit
  always_comb begin
    o_cause_set = '0;
    for (int unsigned idx = 0; idx < N_ERR; idx++) begin
      logged[idx] = valid_r[idx] && (err_r[idx].cause != ERR_ECC_CORR);
      for (int unsigned cause = 0; cause < ERR_CAUSES; cause++) begin
        if (valid_r[idx] && err_r[idx].cause == hly_err_cause_e'(cause)) begin
          o_cause_set[cause] = 1'b1;
        end
      end
    end
  end

  assign first = logged & (~logged + N_ERR'(1));

  always_comb begin
    first_err = '0;
    num       = '0;
    for (int unsigned idx = 0; idx < N_ERR; idx++) begin
      first_err = first_err | (first[idx] ? err_r[idx] : '0);
      num       = num + NUM_W'(logged[idx]);
    end
  end

  // The pop count is registered ahead of the saturating add, so the log and
  // count follow the errors by one more cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      any_r <= 1'b0;
      num_r <= '0;
    end else begin
      any_r <= (logged != '0);
      num_r <= num;
    end
    first_err_r <= first_err;
  end

  // ==========================================================================
  // Log update
  // ==========================================================================

  // A clear in the same cycle as new errors is applied first
  always_comb begin
    log_valid_nxt = log_valid_r && !i_clear;
    log_nxt       = i_clear ? '0 : log_r;
    count_nxt     = i_clear ? '0 : count_r;
    overflow_nxt  = overflow_r && !i_clear;

    if (any_r) begin
      if (!log_valid_nxt) begin
        log_nxt = first_err_r;
      end
      overflow_nxt  = overflow_nxt || log_valid_nxt || (num_r > NUM_W'(1));
      log_valid_nxt = 1'b1;
    end

    sum = {1'b0, count_nxt} + (ERR_COUNT_W + 1)'(num_r);
    if (sum[ERR_COUNT_W]) begin
      count_nxt = '1;
    end else begin
      count_nxt = sum[ERR_COUNT_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_valid_r <= 1'b0;
      log_r       <= '0;
      count_r     <= '0;
      overflow_r  <= 1'b0;
    end else begin
      log_valid_r <= log_valid_nxt;
      log_r       <= log_nxt;
      count_r     <= count_nxt;
      overflow_r  <= overflow_nxt;
    end
  end

  assign o_log_valid = log_valid_r;
  assign o_log       = log_r;
  assign o_count     = count_r;
  assign o_overflow  = overflow_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_first_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(first));

  a_count_matches_logged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) any_r == (num_r != '0));

  a_count_needs_log :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (count_r != '0) |-> log_valid_r);

  a_overflow_needs_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      overflow_r && (count_r != '1) |-> count_r > count_t'(1));
`endif

endmodule
