// ============================================================================
// maint_random.svh : random maintenance beside the random host traffic
// ============================================================================

// Translated MiB 0x100 to 0x13F hold every cacheable window of the random
// traffic
localparam addr_t MR_LOW = 40'h00_1000_0000;
localparam int MR_LINES = 'h10_0000;

bit mr_traffic_done = 1'b0;
int mr_ops[4][3];

// Operations one after another, with random gaps, until the traffic ends
task automatic mr_maint_loop();
  int op;
  int scope;
  int part;
  addr_t first;
  addr_t last;
  longint started;
  longint done;
  while (!mr_traffic_done) begin
    op    = pick(0, 99) < 5 ? 0 : pick(1, 3);
    scope = pick(0, 2);
    part  = pick(0, 4);
    first = MR_LOW + addr_t'(pick(0, MR_LINES - 1)) * 64;
    last  = first + addr_t'(pick(0, 'h4000)) * 64;
    if (scope == MC_RANGE) mc_maint_range(first, last);
    mc_maint_start(op, scope, part, started);
    mc_maint_wait(400_000, done);
    mr_ops[op][scope]++;
    wait_cycles(pick(0, 200));
  end
endtask

// Single-bit data errors at random places, never twice in one word, so
// that every one stays correctable
bit mr_flipped[longint];
int mr_flips = 0;

task automatic mr_flip_loop(int unsigned period);
  int slice;
  int set;
  int way;
  int bit_index;
  longint key;
  while (!mr_traffic_done) begin
    wait_cycles(pick(period / 2, period * 3 / 2));
    slice = pick(0, int'(SLICES) - 1);
    set = pick(0, int'(SETS) - 1);
    way = pick(0, 15);
    bit_index = pick(0, 575);
    key = ((longint'(slice) * SETS + set) * 16 + way) * 8 +
        (bit_index < 512 ? bit_index / 64 : (bit_index - 512) / 8);
    if (mr_flipped.exists(key)) continue;
    mr_flipped[key] = 1'b1;
    mc_flip(slice, set, way, bit_index);
    mr_flips++;
  end
endtask

task automatic test_maint_random();
  int unsigned txns = 1500;
  int unsigned scrub = 0;
  int unsigned flip_period = 0;
  logic [31:0] cause;
  void'($value$plusargs("TXNS=%d", txns));
  void'($value$plusargs("SCRUB=%d", scrub));
  void'($value$plusargs("FLIP_PERIOD=%d", flip_period));
  reg_write(16'h018, 32'(scrub));
  random_regions();
  random_windows();
  mem_rd_err(40'h00_1060_0000, 40'h00_1060_0FFF, 2'b10);
  mem_wr_err(40'h00_1060_2000, 40'h00_1060_2FFF, 2'b10);
  mem_write_checks_on();
  hosts_backpressure(80, 80);
  hosts_late_w(10, 100);
  hosts_gaps(10, 10);
  hosts_outstanding(24, 24);
  fork
    begin
      fork
        random_host(0, txns, 0, 0);
        random_host(1, txns, 0, 0);
        random_host(2, txns, 0, 0);
        random_host(3, txns, 0, 0);
        random_commits(txns);
      join
      hosts_wait_idle(400_000);
      mr_traffic_done = 1'b1;
    end
    mr_maint_loop();
    if (flip_period != 0) mr_flip_loop(flip_period);
  join
  if (flip_period != 0) begin
    reg_read(16'h020, cause);
    $display("maint_random: %0d single-bit data errors injected, INT_CAUSE 0x%08h", mr_flips,
             cause);
  end
  for (int op = 0; op < 4; op++) begin
    $display("maint_random: %s %0d, %s %0d, %s %0d", mc_op_name(op, MC_RANGE), mr_ops[op][0],
             mc_op_name(op, MC_PART), mr_ops[op][1], mc_op_name(op, MC_ALL), mr_ops[op][2]);
  end
  $display(
      "model: %0d reads, %0d writes, %0d bytes checked, %0d consumes, %0d uncached, %0d bypass",
      hly_model_stat(STAT_READS), hly_model_stat(STAT_WRITES), hly_model_stat(STAT_BYTES_CHECKED),
      hly_model_stat(STAT_CONSUMES), hly_model_stat(STAT_UNCACHED), hly_model_stat(STAT_BYPASS));
  mc_clean_all_check("maint_random");
endtask

initial begin
  if (test_selected("maint_random")) begin
    wait_ready();
    test_maint_random();
    finish_test();
  end
end
