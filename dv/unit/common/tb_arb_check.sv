// ============================================================================
// tb_arb_check.sv : one arbiter against a reference model
// ============================================================================

module tb_arb_check
  import hly_pkg::*;
#(
    parameter int unsigned N         = 4,
    parameter bit          AGE_BOUND = 1'b0,
    parameter int unsigned CYCLES    = 20000
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done,
    output int   o_errors
);

  localparam int unsigned IDX_W = $clog2(N > 1 ? N : 2);
  localparam int unsigned AGE_MAX = (1 << AGE_W) - 1;

  logic        [    N-1:0] req;
  logic        [    N-1:0] iso;
  logic        [    N-1:0] low;
  age_t                    age_limit;
  logic                    take;
  logic        [    N-1:0] gnt;
  logic        [IDX_W-1:0] gnt_idx;

  // Reference state
  int                      ptr_upper;
  int                      ptr_lower;
  int                      ptr_lowest;
  int                      ages            [N];
  logic        [    N-1:0] aged;
  int                      expected;
  logic                    expected_upper;
  logic                    expected_lowest;
  int                      waits           [N];
  int                      limit_seen      [N];
  int                      longest_wait;
  int unsigned             grants;
  int unsigned             upper_grants;
  int unsigned             lower_grants;
  int unsigned             lowest_grants;
  int unsigned             low_aged_grants;
  int unsigned             low_iso_held;

  hly_arb #(
      .N(N)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (req),
      .i_iso      (iso),
      .i_low      (low),
      .i_age_limit(age_limit),
      .i_take     (take),
      .o_gnt      (gnt),
      .o_gnt_idx  (gnt_idx)
  );

  function automatic int pick(logic [N-1:0] bits, int start);
    for (int step = 0; step < N; step++) begin
      if (bits[(start+step)%N]) begin
        return (start + step) % N;
      end
    end
    return -1;
  endfunction

  // Expected winner before the edge
  // An over-budget request sits below the lower group until it has aged, and
  // its ISO bit does not lift it.
  task automatic predict();
    logic [N-1:0] upper;
    logic [N-1:0] lower;
    logic [N-1:0] lowest;
    for (int idx = 0; idx < N; idx++) begin
      upper[idx] = req[idx] && (aged[idx] || (iso[idx] && !low[idx]));
    end
    lowest          = req & low & ~upper;
    lower           = req & ~upper & ~lowest;
    expected_upper  = (upper != '0);
    expected_lowest = !expected_upper && (lower == '0) && (lowest != '0);
    if (expected_upper) begin
      expected = pick(upper, ptr_upper);
    end else if (lower != '0) begin
      expected = pick(lower, ptr_lower);
    end else begin
      expected = pick(lowest, ptr_lowest);
    end
  endtask

  task automatic check();
    logic [N-1:0] expected_gnt;
    expected_gnt = (expected >= 0) ? (N'(1) << expected) : '0;
    if (gnt !== expected_gnt) begin
      $error("arb N%0d: grant %b, expected %b (req %b iso %b low %b aged %b)", N, gnt,
             expected_gnt, req, iso, low, aged);
      o_errors++;
    end else if (expected >= 0 && int'(gnt_idx) != expected) begin
      $error("arb N%0d: grant index %0d, expected %0d", N, gnt_idx, expected);
      o_errors++;
    end
  endtask

  // Reference update at the edge. The aged flags take the limit of the cycle
  // before, as the arbiter registers them.
  task automatic update();
    if (take && expected >= 0 && low[expected] && expected_upper) begin
      low_aged_grants++;
    end
    for (int idx = 0; idx < N; idx++) begin
      if (req[idx] && low[idx] && iso[idx] && !aged[idx] && !(take && expected == idx)) begin
        low_iso_held++;
      end
    end
    for (int idx = 0; idx < N; idx++) begin
      if (!req[idx] || (take && expected == idx)) begin
        ages[idx] = 0;
      end else if (ages[idx] < AGE_MAX) begin
        ages[idx]++;
      end
      aged[idx] = (ages[idx] >= int'(age_limit));
    end
    if (take && expected >= 0) begin
      grants++;
      if (expected_upper) begin
        ptr_upper = (expected + 1) % N;
        upper_grants++;
      end else if (expected_lowest) begin
        ptr_lowest = (expected + 1) % N;
        lowest_grants++;
      end else begin
        ptr_lower = (expected + 1) % N;
        lower_grants++;
      end
    end
  endtask

  // Waiting time of each request, and the largest limit during the wait
  task automatic track_waits();
    for (int idx = 0; idx < N; idx++) begin
      if (req[idx] && !(take && expected == idx)) begin
        waits[idx]++;
        if (int'(age_limit) > limit_seen[idx]) begin
          limit_seen[idx] = int'(age_limit);
        end
      end else begin
        limit_seen[idx] = 0;
        if (req[idx] && waits[idx] > longest_wait) begin
          longest_wait = waits[idx];
        end
        waits[idx] = 0;
      end
    end
  endtask

  // A waiting request keeps its ISO bit, and its low bit follows a budget
  // that may change in any cycle.
  task automatic drive_random(int take_pct, int iso_pct, int drop_pct, int low_pct, int flip_pct);
    for (int idx = 0; idx < N; idx++) begin
      if (req[idx] && !(take && expected == idx)) begin
        if ($urandom_range(99) < drop_pct) begin
          req[idx] = 1'b0;
        end
      end else begin
        req[idx] = ($urandom_range(99) < 50);
        iso[idx] = ($urandom_range(99) < iso_pct);
        low[idx] = ($urandom_range(99) < low_pct);
      end
      if ($urandom_range(99) < flip_pct) begin
        low[idx] = ~low[idx];
      end
    end
    take = 1'b0;
  endtask

  initial begin
    int take_pct;
    int iso_pct;
    int drop_pct;
    int low_pct;
    int flip_pct;
    o_done          = 1'b0;
    o_errors        = 0;
    req             = '0;
    iso             = '0;
    low             = '0;
    take            = 1'b0;
    age_limit       = age_t'(8);
    ptr_upper       = 0;
    ptr_lower       = 0;
    ptr_lowest      = 0;
    expected        = -1;
    aged            = '0;
    longest_wait    = 0;
    grants          = 0;
    upper_grants    = 0;
    lower_grants    = 0;
    lowest_grants   = 0;
    low_aged_grants = 0;
    low_iso_held    = 0;
    take_pct        = 80;
    iso_pct         = 20;
    drop_pct        = 2;
    low_pct         = 30;
    flip_pct        = 2;
    for (int idx = 0; idx < N; idx++) begin
      ages[idx]       = 0;
      waits[idx]      = 0;
      limit_seen[idx] = 0;
    end
    @(posedge i_clk iff i_rst_n);
    #1;

    if (AGE_BOUND) begin
      // Every requester but the last is isochronous and always asks, and the
      // low bits toggle at random
      age_limit = age_t'(20);
      iso       = '0;
      for (int idx = 0; idx < N - 1; idx++) begin
        iso[idx] = 1'b1;
      end
      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        if (cycle % 100 == 0) begin
          age_limit = age_t'($urandom_range(0, 40));
        end
        req = '1;
        for (int idx = 0; idx < N; idx++) begin
          if ($urandom_range(99) < 10) begin
            low[idx] = ~low[idx];
          end
        end
        #1;
        predict();
        take = 1'b1;
        check();
        @(posedge i_clk);
        track_waits();
        update();
        #1;
        for (int idx = 0; idx < N; idx++) begin
          if (waits[idx] > limit_seen[idx] + N) begin
            $error("arb N%0d: request %0d waited %0d cycles, limit %0d", N, idx, waits[idx],
                   limit_seen[idx]);
            o_errors++;
          end
        end
      end
      if (grants < CYCLES - 1 || longest_wait == 0 || low_aged_grants == 0) begin
        $error("arb N%0d: %0d grants, %0d from the lower group, longest wait %0d", N, grants,
               lower_grants, longest_wait);
        o_errors++;
      end
    end else begin
      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        if (cycle % 1000 == 0) begin
          age_limit = age_t'(($urandom_range(9) == 0) ? AGE_MAX : $urandom_range(0, 24));
          take_pct  = $urandom_range(30, 100);
          iso_pct   = $urandom_range(0, 50);
          drop_pct  = $urandom_range(0, 5);
          low_pct   = ($urandom_range(4) == 0) ? 0 : $urandom_range(0, 100);
          flip_pct  = $urandom_range(0, 10);
        end
        drive_random(take_pct, iso_pct, drop_pct, low_pct, flip_pct);
        #1;
        predict();
        take = (expected >= 0) && ($urandom_range(99) < take_pct);
        check();
        @(posedge i_clk);
        update();
        #1;
      end
      if (grants < CYCLES / 4 || (N > 1 && (upper_grants == 0 || lower_grants == 0 ||
          lowest_grants == 0 || low_aged_grants == 0 || low_iso_held == 0))) begin
        $error(
            "arb N%0d: %0d grants, %0d upper, %0d lower, %0d lowest, %0d low aged, %0d low ISO held",
            N, grants, upper_grants, lower_grants, lowest_grants, low_aged_grants, low_iso_held);
        o_errors++;
      end
    end
    $display(
        "arb N%0d%s: %0d grants, %0d upper, %0d lower, %0d lowest, %0d low aged, longest wait %0d",
        N, AGE_BOUND ? " age bound" : "", grants, upper_grants, lower_grants, lowest_grants,
        low_aged_grants, longest_wait);
    o_done = 1'b1;
  end

endmodule
