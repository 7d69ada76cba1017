// ============================================================================
// reset_regs.svh : window table and missed triggers across a short reset
// ============================================================================

// First-cycle accesses fall in window 0 of the set-up before the reset
localparam addr_t RR_FIRST = 40'h00_0010_0000;
localparam logic [15:0] RR_SHADOW = 16'h100;
localparam logic [15:0] RR_ACTIVE = 16'h200;
localparam int RR_CAP_MISS = 21;

function automatic logic [15:0] rr_missed_addr(int ring);
  return 16'h314 + 16'(32 * ring);
endfunction

// ----------------------------------------------------------------------------
// Reset with first-cycle accesses
// ----------------------------------------------------------------------------

// Hosts 0 and 2 read and hosts 1 and 3 write in the first cycle after the
// reset. No window is enabled by then, so every one of them answers DECERR
// once the initialization walk is over.
task automatic rr_reset(string what);
  hly_axi_txn queued[HOSTS][$];
  hly_axi_txn first[HOSTS];
  longint last_clear;
  longint first_set;
  int unsigned cycles;

  for (int h = 0; h < HOSTS; h++) begin
    if (h % 2 == 0)
      first[h] = make_burst(1'b0, RR_FIRST + addr_t'(h) * 64, 8'd1, 3'd5, BURST_INCR, 6'(h));
    else first[h] = dt_write_txn(RR_FIRST + addr_t'(h) * 64, 1, 5, BURST_INCR, h, 0);
    first[h].model_on = 1'b0;
    queued[h].push_back(first[h]);
  end
  hosts_gaps(0, 0);
  hosts_late_w(0, 0);
  cycles = dt_reset_cycles(1);
  $display("%s: reset for %0d edges at cycle %0d", what, cycles, cycle);
  dt_reset_with_access(cycles, '1, queued);
  dt_ref.delete();
  dt_ref_from_memory = 1'b1;

  dt_check_first_apb(what);
  dt_poll_init_done(20 * longint'(SETS) + 1000, last_clear, first_set);
  dt_watch_ready = 1'b0;
  dt_check_first_cycle(4'b0101, 4'b1010, what);
  for (int h = 0; h < HOSTS; h++) begin
    string name;
    name = $sformatf("%s: host %0d first-cycle %s", what, h, first[h].write ? "write" : "read");
    dt_wait_done(first[h], 20_000, name);
    if (first[h].write) dt_check_bresp(first[h], 2'b11, name);
    else void'(dt_check_read(first[h], null, 2'b11, name));
  end
endtask

// ----------------------------------------------------------------------------
// Register checks
// ----------------------------------------------------------------------------

// Both copies of every window at their reset value of 0, and no commit pending
task automatic rr_expect_windows(string what);
  logic [31:0] value;
  int wrong;
  wrong = 0;
  for (int w = 0; w < WINDOWS; w++) begin
    for (int offset = 0; offset < 16; offset += 4) begin
      reg_read(RR_SHADOW + 16'(16 * w + offset), value);
      if (value !== 32'h0) begin
        tb_fail($sformatf("%s: shadow window %0d +0x%0h reads 0x%08h", what, w, offset, value));
        wrong++;
      end
      reg_read(RR_ACTIVE + 16'(16 * w + offset), value);
      if (value !== 32'h0) begin
        tb_fail($sformatf("%s: active window %0d +0x%0h reads 0x%08h", what, w, offset, value));
        wrong++;
      end
    end
  end
  reg_read(16'h008, value);
  if (value[1] !== 1'b0) tb_fail($sformatf("%s: STATUS 0x%08h shows a commit pending", what, value));
  $display("%s: %0d window registers differ from their reset value", what, wrong);
endtask

task automatic rr_expect_missed(int ring, logic [31:0] count, string what);
  logic [31:0] value;
  reg_read(rr_missed_addr(ring), value);
  if (value !== count) begin
    tb_fail($sformatf("%s: CAP_MISSED of ring %0d reads 0x%08h, expected 0x%08h", what, ring, value,
                      count));
  end
endtask

task automatic rr_expect_cap_miss(bit set, string what);
  logic [31:0] value;
  reg_read(16'h020, value);
  if (value[RR_CAP_MISS] !== set) begin
    tb_fail($sformatf("%s: INT_CAUSE 0x%08h, CAP_MISS expected %b", what, value, set));
  end
endtask

// A trigger of a disabled ring is refused, and the model is told of it
task automatic rr_refused_trigger(int ring, string what);
  logic err;
  int predicted;
  u_apb.write(16'h308 + 16'(32 * ring), 32'h1, err);
  predicted = hly_model_apb_write(int'(16'h308 + 16'(32 * ring)), 1, 'hF, apb_access_cycle());
  if (predicted >= 0 && err !== 1'(predicted)) begin
    tb_fail($sformatf("%s: CAP_TRIGGER of ring %0d answered PSLVERR %b, model expects %0d", what,
                      ring, err, predicted));
  end
  if (err !== 1'b1) begin
    tb_fail($sformatf("%s: CAP_TRIGGER of disabled ring %0d accepted", what, ring));
  end
endtask

// ============================================================================
// Window table
// ============================================================================

// Every window set and committed, with traffic through the first three, and
// the shadow copies changed again without a commit before the reset
task automatic test_reset_windows();
  string what = "reset_windows";

  dt_set_window(0, win_ctrl(1'b1, 0, 1'b0, 0, 1'b0, 1'b0), 20'h001, 20'h001, 20'h101);
  rt_windows();
  for (int w = 3; w < WINDOWS; w++) begin
    dt_set_window(w, win_ctrl(w % 2 == 0, (w % 4 == 1) ? 2 : 0, w % 3 == 0, w % PARTS, w % 5 == 0,
                              1'b0), 20'h400 + 20'(16 * w), 20'h400 + 20'(16 * w + 3),
                  20'h800 + 20'(16 * w));
  end
  commit_windows(10_000);
  hosts_outstanding(16, 16);
  fork
    rt_traffic(0, 60);
    rt_traffic(1, 60);
    rt_traffic(2, 60);
    rt_traffic(3, 60);
  join
  hosts_wait_idle(50_000);
  for (int w = 0; w < WINDOWS; w++) begin
    set_window(w, win_ctrl(1'b1, 0, 1'b0, (w + 1) % PARTS, 1'b1, 1'b0), 20'hA00 + 20'(w),
               20'hA00 + 20'(w), 20'hB00 + 20'(w));
  end

  rr_reset(what);
  rr_expect_windows({what, ", after reset"});
  rr_expect_missed(0, 32'h0, {what, ", after reset"});

  // A commit after the reset moves the table, and traffic goes through it
  dt_set_window(0, win_ctrl(1'b1, 0, 1'b0, 0, 1'b0, 1'b0), 20'h001, 20'h001, 20'h101);
  rt_windows();
  commit_windows(10_000);
  fork
    rt_traffic(0, 60);
    rt_traffic(1, 60);
    rt_traffic(2, 60);
    rt_traffic(3, 60);
  join
  hosts_wait_idle(50_000);
  dt_ref_from_memory = 1'b0;
endtask

// ============================================================================
// Missed-trigger counters
// ============================================================================

// Refused triggers with no window committed: one of ring 0, as seen in the
// field, and two of ring 5
task automatic test_reset_cap_missed();
  string what = "reset_cap_missed";

  rr_refused_trigger(0, what);
  rr_refused_trigger(5, what);
  rr_refused_trigger(5, what);
  for (int r = 0; r < RINGS; r++) begin
    rr_expect_missed(r, (r == 0) ? 32'h1 : (r == 5) ? 32'h2 : 32'h0, {what, ", before reset"});
  end
  rr_expect_cap_miss(1'b1, {what, ", before reset"});

  rr_reset(what);
  for (int r = 0; r < RINGS; r++) rr_expect_missed(r, 32'h0, {what, ", after reset"});
  rr_expect_cap_miss(1'b0, {what, ", after reset"});
  rr_expect_windows({what, ", after reset"});

  // The count starts again from the reset
  rr_refused_trigger(0, {what, ", after reset"});
  rr_expect_missed(0, 32'h1, {what, ", after reset"});
  rr_expect_cap_miss(1'b1, {what, ", after reset"});
  dt_ref_from_memory = 1'b0;
endtask

// ============================================================================
// Dispatch
// ============================================================================

initial begin
  if (test_selected("reset_windows")) begin
    wait_ready();
    test_reset_windows();
    finish_test();
  end
end

initial begin
  if (test_selected("reset_cap_missed")) begin
    wait_ready();
    test_reset_cap_missed();
    finish_test();
  end
end
