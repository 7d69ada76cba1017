// ============================================================================
// race_tests.svh : register writes racing stash bursts, directed
// ============================================================================

logic [31:0] rt_seq[PORT_CHANNELS];
bit rt_running = 1'b0;

// ----------------------------------------------------------------------------
// Traffic
// ----------------------------------------------------------------------------

// Host reads and writes in the host window on ports 1 to 3 while the flag is up
task automatic rt_hosts_start();
  rt_running = 1'b1;
  for (int h = 1; h < HOSTS; h++) begin
    automatic int host = h;
    fork
      while (rt_running && !rc_stop) begin
        st_host_traffic(host, 4, {ST_HOST_MB, 20'h0}, {ST_HOST_MB, 20'h0} + 'hFFFF, 0, pick(0, 30));
      end
    join_none
  end
endtask

task automatic rt_hosts_stop();
  rt_running = 1'b0;
  hosts_wait_idle(100_000);
endtask

// Bursts of the given channels, at most `queued` waiting in the source
task automatic rt_bursts(int count, logic [7:0] channels, int max_bytes, int queued);
  hly_stash_burst burst;
  int channel;
  int bytes;
  for (int i = 0; i < count; i++) begin
    do channel = pick(0, PORT_CHANNELS - 1); while (!channels[channel]);
    bytes = st_random_length();
    if (bytes > max_bytes) bytes = max_bytes;
    burst = st_burst(channel, rt_seq[channel], bytes);
    rt_seq[channel]++;
    burst.idle_before = pick(0, 99) < 20 ? pick(1, 30) : 0;
    st_send(burst);
    while (u_stash.pending() > queued) @(posedge clk);
  end
endtask

// Wait until `count` more bursts have had their last beat taken
task automatic rt_wait_taken(int count);
  int target;
  target = hly_model_stash_count() + count;
  while (hly_model_stash_count() < target && u_stash.pending() != 0) @(posedge clk);
endtask

// ----------------------------------------------------------------------------
// Checks after an episode
// ----------------------------------------------------------------------------

task automatic rt_settle(string what, int rings);
  rc_resolve(what);
  for (int ring = 0; ring < rings; ring++) begin
    logic [31:0] value;
    reg_read(16'h400 + 16'(32 * ring), value);
    if (value[0]) st_consume(ring, 256, what);
  end
  st_check_regs(what);
  st_check_errlog(what);
  st_errlog_clear();
endtask

// Ring 0 is left full: its newest lines are read, and no consumer write
// frees it
task automatic rt_settle_full(string what);
  longint vis;
  longint entries;
  rc_resolve(what);
  entries = hly_model_stash_ring(0, RING_ENTRIES);
  vis = hly_model_stash_ring(0, RING_VISIBLE);
  st_check_ring(0, int'((vis[23:0] + entries - 128) % entries), 128, what);
  st_check_regs(what);
  st_check_errlog(what);
endtask

// ----------------------------------------------------------------------------
// A ring disabled and enabled again with bursts in flight
// ----------------------------------------------------------------------------

task automatic test_race_ring_enable();
  int rounds = 6;
  int ring;
  int sizes[2] = '{1, 2};
  int refused = 0;
  logic [31:0] prod;
  logic err;
  longint done;
  void'($value$plusargs("ROUNDS=%d", rounds));

  st_setup(1'b0);
  st_ring(0, ST_RING0_MB, sizes[0], 1, 8'b0000_0011);
  st_ring(1, ST_RING1_MB, sizes[1], 0, 8'b0000_0011);
  for (int c = 0; c < 2; c++) begin
    rt_seq[c] = 32'(c) << 20;
    st_channel(c, rt_seq[c], 1'b1);
  end
  st_errlog_clear();
  rt_hosts_start();

  for (int round = 0; round < rounds; round++) begin
    ring = round % 2;

    // Disabled with bursts in flight, and ring 1 resized before they retire
    rc_begin();
    fork
      rt_bursts(24, 8'b0000_0011, 4096, 6);
      begin
        rt_wait_taken(pick(2, 10));
        st_ring_off(ring);
        if (ring == 1) begin
          sizes[1] = 3 - sizes[1];
          reg_write(16'h428, 32'(sizes[1]));
        end
      end
    join
    rt_settle($sformatf("ring %0d disable round %0d", ring, round), 2);

    // Enabled again with bursts in flight, and a consumer write of the old
    // producer pointer in the following transfer
    reg_read(16'h40C + 16'(32 * ring), prod);
    rc_begin();
    fork
      rt_bursts(24, 8'b0000_0011, 4096, 6);
      begin
        rt_wait_taken(pick(2, 10));
        st_ring(ring, st_ring_base[ring], sizes[ring], pick(0, 2), 8'b0000_0011);
        if (prod[23:0] != 0) begin
          rt_cons_write(ring, prod, err, done);
          if (err) refused++;
        end
      end
    join
    rt_settle($sformatf("ring %0d enable round %0d", ring, round), 2);
  end
  rt_hosts_stop();
  $display("ring enable: %0d episodes, %0d writes raced bursts, %0d old producer values refused",
           rc_episodes, rc_ambiguous, refused);
  if (rc_ambiguous == 0) tb_fail("ring enable: no write met a burst in flight");
endtask

// ----------------------------------------------------------------------------
// Channels enabled, disabled and resynchronized with bursts in flight
// ----------------------------------------------------------------------------

// One channel write of a random kind. The source takes up the channel's new
// numbering at once, so bursts already queued race the write.
task automatic rt_channel_race(int channel);
  logic [31:0] start;
  case (pick(0, 3))
    0: begin
      reg_write(16'h600 + 16'(16 * channel), 32'h0);
      wait_cycles(pick(1, 200));
      start = rt_seq[channel] + 32'(pick(0, 100));
      st_channel(channel, start, 1'b1);
    end
    1: begin
      start = rt_seq[channel] + 32'(pick(64, 5000));
      st_resync(channel, start);
    end
    2: begin
      start = rt_seq[channel] - 32'(pick(1, 70));
      st_resync(channel, start);
    end
    default: begin
      reg_write(16'h600 + 16'(16 * channel), 32'h0);
      wait_cycles(pick(1, 40));
      start = rt_seq[channel];
      st_resync(channel, start);
      reg_write(16'h600 + 16'(16 * channel), 32'h1);
    end
  endcase
  rt_seq[channel] = start;
endtask

task automatic test_race_channel();
  int rounds = 12;
  void'($value$plusargs("ROUNDS=%d", rounds));

  st_setup(1'b0);
  st_ring(0, ST_RING0_MB, 1, 1, 8'b0000_1111);
  for (int c = 0; c < 4; c++) begin
    rt_seq[c] = 32'(c) << 24;
    st_channel(c, rt_seq[c], 1'b1);
  end
  st_errlog_clear();
  rt_hosts_start();

  for (int round = 0; round < rounds; round++) begin
    rc_begin();
    fork
      rt_bursts(32, 8'b0000_1111, 4096, 6);
      begin
        repeat (3) begin
          rt_wait_taken(pick(1, 8));
          rt_channel_race(pick(0, 3));
        end
      end
    join
    rt_settle($sformatf("channel round %0d", round), 1);
  end
  rt_hosts_stop();
  $display("channel: %s", st_summary(0, hly_model_stash_count() - 1));
  $display("channel: %0d episodes, %0d writes raced bursts", rc_episodes, rc_ambiguous);
  if (rc_ambiguous == 0) tb_fail("channel: no write met a burst in flight");
endtask

// ----------------------------------------------------------------------------
// Consumer pointer writes against overwrite moves
// ----------------------------------------------------------------------------

// A RING_CONS write whose response the caller sees
task automatic rt_cons_write(int ring, logic [31:0] value, output logic err, output longint done);
  logic [15:0] addr;
  int predicted;
  addr = 16'h410 + 16'(32 * ring);
  u_apb.write(addr, value, err);
  done = apb_access_cycle();
  predicted = hly_model_apb_write(int'(addr), int'(value), 'hF, done);
  if (predicted == -2) hly_model_apb_result(int'(addr), int'(value), 'hF, int'(err));
  else if (predicted >= 0 && err !== 1'(predicted))
    tb_fail($sformatf("RING_CONS write 0x%08h: PSLVERR %b, expected %0d", value, err, predicted));
endtask

function automatic logic [31:0] rt_ptr_add(logic [31:0] value, int lines, int ring);
  longint entries;
  longint offset;
  entries = hly_model_stash_ring(ring, RING_ENTRIES);
  offset  = longint'(value[23:0]) + lines;
  if (offset >= entries) return {~value[31], 7'h0, 24'(offset - entries)};
  return {value[31], 7'h0, 24'(offset)};
endfunction

// The consumer frees a few lines at a time, so the ring stays full and every
// burst still moves the consumer pointer
task automatic rt_nibble(int ring, output logic err, output longint done);
  logic [31:0] cons;
  reg_read(16'h410 + 16'(32 * ring), cons);
  st_poll_retired("consumer");
  rt_cons_write(ring, rt_ptr_add(cons, pick(1, 8), ring), err, done);
endtask


// Ring 0 in overwrite and full, so every 4 KiB burst moves its consumer
task automatic rt_overwrite_setup();
  st_setup(1'b0);
  st_ring(0, ST_RING0_MB, 1, 1, 8'b0000_0011);
  for (int c = 0; c < 2; c++) begin
    rt_seq[c] = 32'(c) << 24;
    st_channel(c, rt_seq[c], 1'b1);
  end
  for (int i = 0; i < int'(hly_model_stash_ring(0, RING_ENTRIES)) / 64 + 8; i++) begin
    st_send(st_burst(i % 2, rt_seq[i%2], 4096));
    rt_seq[i%2]++;
    while (u_stash.pending() > 6) @(posedge clk);
  end
  st_wait_quiet(200_000, "overwrite fill");
  if (hly_model_stash_ring(0, RING_LOST) == 0) tb_fail("overwrite fill: ring 0 did not overrun");
  st_errlog_clear();
endtask

// A ring brought back to less than one burst of free space
task automatic rt_refill(int ring);
  logic [31:0] prod;
  logic [31:0] cons;
  longint entries;
  longint fill;
  entries = hly_model_stash_ring(ring, RING_ENTRIES);
  forever begin
    reg_read(16'h40C + 16'(32 * ring), prod);
    reg_read(16'h410 + 16'(32 * ring), cons);
    fill = (prod[31] == cons[31]) ? longint'(prod[23:0]) - longint'(cons[23:0]) :
        entries - longint'(cons[23:0]) + longint'(prod[23:0]);
    if (entries - fill < 64) return;
    repeat ((entries - fill) / 64) begin
      st_send(st_burst(0, rt_seq[0], 4096));
      rt_seq[0]++;
      while (u_stash.pending() > 6) @(posedge clk);
    end
    rt_wait_retired();
  end
endtask

task automatic rt_wait_retired();
  st_wait_sent(100_000, "consumer");
  while (hly_model_stash_retired_count() != hly_model_stash_count()) begin
    st_poll_retired("consumer");
    wait_cycles(10);
  end
endtask

// One 4 KiB burst into a full ring, and a consumer write answered `offset`
// cycles after the burst's last beat. The write frees more lines than the
// burst's overwrite move takes, so it can only be refused by meeting that move.
task automatic rt_timed_write(int ring, int offset, output logic err, output longint done);
  hly_stash_burst burst;
  logic [31:0] cons;
  rt_refill(ring);
  reg_read(16'h410 + 16'(32 * ring), cons);
  st_poll_retired("consumer");
  burst = st_burst(0, rt_seq[0], 4096);
  rt_seq[0]++;
  st_send(burst);
  while (!burst.done) @(posedge clk);
  while (cycle < burst.t_last + offset - 3) @(posedge clk);
  rt_cons_write(ring, rt_ptr_add(cons, 65 + pick(0, 15), ring), err, done);
endtask

// Cycles from a burst's last beat to the first RING_CONS read that shows its
// overwrite move
task automatic rt_move_latency(int ring, output int latency);
  hly_stash_burst burst;
  logic [31:0] cons_before;
  logic [31:0] value;
  logic err;
  rt_refill(ring);
  reg_read(16'h410 + 16'(32 * ring), cons_before);
  burst = st_burst(0, rt_seq[0], 4096);
  rt_seq[0]++;
  st_send(burst);
  while (!burst.done) @(posedge clk);
  latency = -1;
  while (cycle < burst.t_last + 400) begin
    u_apb.read(16'h410 + 16'(32 * ring), value, err);
    if (value != cons_before) begin
      latency = int'(cycle - burst.t_last);
      break;
    end
  end
  rt_wait_retired();
endtask

int rt_sweep_refusals = 0;

// Consumer writes swept over the cycles around the overwrite move
task automatic rt_sweep(int ring, int passes, string what);
  int latency;
  logic err;
  longint done;
  rt_move_latency(ring, latency);
  if (latency < 0) begin
    tb_fail($sformatf("%s: no overwrite move seen after a burst into a full ring", what));
    return;
  end
  $display("%s: RING_CONS shows the overwrite move %0d cycles after the last beat", what, latency);
  for (int pass = 0; pass < passes; pass++) begin
    for (int offset = latency - 12; offset <= latency + 4; offset++) begin
      rt_timed_write(ring, offset < 3 ? 3 : offset, err, done);
      rt_wait_retired();
      if (err) begin
        rt_sweep_refusals++;
        $display("%s: write answered %0d cycles after the last beat refused", what, offset);
      end
    end
  end
endtask

task automatic test_race_cons_overwrite();
  int rounds = 4;
  void'($value$plusargs("ROUNDS=%d", rounds));

  rt_overwrite_setup();
  rt_hosts_start();
  for (int round = 0; round < rounds; round++) begin
    rc_begin();
    rt_sweep(0, 1, $sformatf("cons overwrite round %0d", round));
    rt_settle_full($sformatf("cons overwrite round %0d", round));
  end
  rt_hosts_stop();
  $display("cons overwrite: %0d consumer writes refused, %0d only by an overwrite move",
           rt_sweep_refusals, rc_racing_refusals);
  if (rc_racing_refusals == 0) tb_fail("cons overwrite: no write refused in the cycle of an overwrite move");
endtask

// ----------------------------------------------------------------------------
// Error log entry of a refused consumer write
// ----------------------------------------------------------------------------

// o_irq of the error log, by cycle
longint rt_irq_rise = -1;
bit rt_irq_watch = 1'b0;

always @(posedge clk) begin
  if (rt_irq_watch && irq && rt_irq_rise < 0) rt_irq_rise = cycle;
end

// A log register read, sampled in its first access cycle, the cycle before its return
task automatic rt_log_read(logic [15:0] addr, output logic [31:0] value, output longint sample);
  logic err;
  u_apb.read(addr, value, err);
  sample = cycle - 1;
  if (err !== 1'b0) tb_fail($sformatf("errlog: read of 0x%03h answered PSLVERR", addr));
endtask

// The entry of a write refused in first access cycle T is read from an access cycle
// in T+3 on, and INT_CAUSE is set in T+2, so o_irq follows by T+4
task automatic rt_check_entry(int refusals, longint done);
  logic [31:0] value;
  longint setup;
  string what;
  what = $sformatf("errlog refusal %0d at cycle %0d", refusals, done);
  repeat (2) begin
    rt_log_read(16'h03C, value, setup);
    if (value[30:0] != 31'(setup >= done + 3 ? refusals : refusals - 1)) begin
      tb_fail($sformatf("%s: ERRLOG_COUNT 0x%08h sampled in cycle %0d", what, value, setup));
    end
  end
  rt_log_read(16'h030, value, setup);
  if (value !== (32'h8000_0000 | (32'(ERR_SRC_REGS) << 8) | 32'(ERR_CONS_REFUSED)))
    tb_fail($sformatf("%s: ERRLOG_INFO 0x%08h", what, value));
  rt_log_read(16'h034, value, setup);
  if (value !== 32'h410) tb_fail($sformatf("%s: ERRLOG_ADDR_LO 0x%08h, expected 0x410", what, value));
  rt_log_read(16'h038, value, setup);
  if (value !== 32'h0) tb_fail($sformatf("%s: ERRLOG_ADDR_HI 0x%08h", what, value));
  if (rt_irq_rise != done + 3)
    tb_fail($sformatf("%s: o_irq rose in cycle %0d", what, rt_irq_rise));
  $display("%s: counted from a read sampled in cycle %0d, o_irq high in cycle %0d", what, done + 3,
           rt_irq_rise);
endtask

// A clear of the log in the access cycle T+3 after a refusal removes it
task automatic rt_check_clear(longint done);
  logic [31:0] value;
  longint setup;
  longint cleared;
  reg_write(16'h03C, 32'h0);
  cleared = cycle;
  rt_log_read(16'h03C, value, setup);
  if (cleared < done + 3) begin
    tb_fail($sformatf("errlog: clear in access cycle %0d, earlier than cycle %0d", cleared, done + 3));
  end else if (value !== 32'h0) begin
    tb_fail($sformatf("errlog: ERRLOG_COUNT 0x%08h after a clear in cycle %0d, refusal in %0d", value,
                      cleared, done));
  end
  rt_log_read(16'h030, value, setup);
  if (value[31]) tb_fail($sformatf("errlog: ERRLOG_INFO 0x%08h still valid after the clear", value));
  $display("errlog: refusal in cycle %0d, log cleared in access cycle %0d", done, cleared);
endtask

task automatic test_race_errlog();
  int refusals = 0;
  int writes = 0;
  int latency;
  int found = -1;
  int offset;
  logic err;
  longint done;

  rt_overwrite_setup();
  rt_hosts_start();
  reg_write(16'h024, 32'h1 << ERR_CONS_REFUSED);
  rc_begin();
  rt_move_latency(0, latency);
  for (int attempt = 0; attempt < 60 && refusals < 3; attempt++) begin
    offset = found >= 0 ? found : latency - 12 + attempt % 17;
    rt_irq_rise  = -1;
    rt_irq_watch = 1'b1;
    rt_timed_write(0, offset < 3 ? 3 : offset, err, done);
    writes++;
    if (err) begin
      refusals++;
      found = offset;
      if (refusals < 3) begin
        rt_check_entry(refusals, done);
      end else begin
        rt_check_clear(done);
      end
      wait_cycles(4);
      reg_write(16'h020, 32'h1 << ERR_CONS_REFUSED);
    end
    rt_irq_watch = 1'b0;
    rt_wait_retired();
  end
  rc_resolve("errlog");
  st_check_errlog("errlog");
  st_check_regs("errlog");
  rt_hosts_stop();
  $display("errlog: %0d consumer writes, %0d refused, %0d refused only by an overwrite move", writes,
           refusals, rc_racing_refusals);
  if (refusals < 3) tb_fail("errlog: fewer than three consumer writes refused at an overwrite move");
  if (rc_racing_refusals != refusals) tb_fail("errlog: a refusal not explained by an overwrite move");
endtask


// ----------------------------------------------------------------------------
// Window commits that move a ring with bursts in flight
// ----------------------------------------------------------------------------

// Ring 0 in window 1 and ring 1 in window 2. Each change is committed while
// bursts to both rings are in flight, and undone by a second commit.
task automatic rt_window_race(int round);
  logic [19:0] remap;
  case (pick(0, 3))
    0: begin
      remap = 20'h200 + 20'(8 * (round % 32));
      dt_set_window(ST_WIN_RING0, st_ring_win_ctrl(0, 1'b0, ST_RING_PART), ST_RING0_MB, ST_RING0_MB,
                    remap);
      commit_windows(50_000);
    end
    1: begin
      dt_set_window(ST_WIN_RING1, st_ring_win_ctrl(1, 1'b0, ST_RING_PART), ST_RING1_MB, ST_RING1_MB,
                    dt_win_remap[ST_WIN_RING1]);
      commit_windows(50_000);
      wait_cycles(pick(0, 300));
      dt_set_window(ST_WIN_RING1, st_ring_win_ctrl(1, 1'b0, ST_RING_PART), ST_RING1_MB,
                    ST_RING1_MB + 1, dt_win_remap[ST_WIN_RING1]);
      commit_windows(50_000);
    end
    2: begin
      dt_set_window(ST_WIN_RING0, st_ring_win_ctrl(0, 1'b0, ST_RING_PART), ST_RING0_MB + 1,
                    ST_RING0_MB + 1, dt_win_remap[ST_WIN_RING0]);
      commit_windows(50_000);
      wait_cycles(pick(0, 300));
      dt_set_window(ST_WIN_RING0, st_ring_win_ctrl(0, 1'b0, ST_RING_PART), ST_RING0_MB, ST_RING0_MB,
                    dt_win_remap[ST_WIN_RING0]);
      commit_windows(50_000);
    end
    default: begin
      dt_set_window(ST_WIN_RING1, st_ring_win_ctrl(2, 1'b0, ST_RING_PART), ST_RING1_MB,
                    ST_RING1_MB + 1, 20'h300 + 20'(2 * (round % 32)));
      commit_windows(50_000);
      wait_cycles(pick(0, 300));
      dt_set_window(ST_WIN_RING1, st_ring_win_ctrl(1, 1'b0, ST_RING_PART), ST_RING1_MB,
                    ST_RING1_MB + 1, dt_win_remap[ST_WIN_RING1]);
      commit_windows(50_000);
    end
  endcase
endtask

// Ring 0 full under backpressure with bursts waiting for space when its
// window is remapped. The waiting bursts count against no window, so the
// swap comes without a consumer, and they are stored under the new table.
task automatic rt_commit_full_ring();
  logic [31:0] prod;
  logic err;
  longint done;
  int stalled;
  int pending;
  int count;
  count = int'(hly_model_stash_ring(0, RING_ENTRIES) - hly_model_stash_ring(0, RING_FILL)) / 64 + 8;
  rc_begin();
  for (int i = 0; i < count; i++) begin
    st_send(st_burst(0, rt_seq[0], 4096));
    rt_seq[0]++;
  end

  // The port stalls once the ring is full
  stalled = 0;
  pending = u_stash.pending();
  while (stalled < 2000) begin
    @(posedge clk);
    if (u_stash.pending() == pending) stalled++;
    else stalled = 0;
    pending = u_stash.pending();
  end
  if (pending == 0) tb_fail("commit full ring: every burst was taken, none waits for space");
  dt_set_window(ST_WIN_RING0, st_ring_win_ctrl(0, 1'b0, ST_RING_PART), ST_RING0_MB, ST_RING0_MB,
                20'h280);
  commit_windows(20_000);

  // A consumer then frees the ring
  while (u_stash.pending() != 0) begin
    reg_read(16'h40C, prod);
    st_poll_retired("commit full ring");
    rt_cons_write(0, prod, err, done);
    wait_cycles(500);
  end
  rt_settle("commit full ring", 2);
endtask

task automatic test_race_commit_remap();
  int rounds = 8;
  void'($value$plusargs("ROUNDS=%d", rounds));

  st_setup(1'b0);
  st_ring(0, ST_RING0_MB, 1, 0, 8'b0000_0011);
  st_ring(1, ST_RING1_MB, 2, 0, 8'b0000_1100);
  for (int c = 0; c < 4; c++) begin
    rt_seq[c] = 32'(c) << 24;
    st_channel(c, rt_seq[c], 1'b1);
  end
  st_errlog_clear();
  rt_hosts_start();

  for (int round = 0; round < rounds; round++) begin
    rc_begin();
    fork
      rt_bursts(32, 8'b0000_1111, 4096, 6);
      begin
        rt_wait_taken(pick(1, 10));
        rt_window_race(round);
      end
    join
    rt_settle($sformatf("commit round %0d", round), 2);
  end
  rt_commit_full_ring();
  rt_hosts_stop();
  $display("commit: %s", st_summary(0, hly_model_stash_count() - 1));
  $display("commit: %0d episodes, %0d writes raced bursts", rc_episodes, rc_ambiguous);
  if (rc_ambiguous == 0) tb_fail("commit: no write met a burst in flight");
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------

initial begin
  if (test_selected("race_ring_enable")) begin
    wait_ready();
    test_race_ring_enable();
    st_finish_report();
    finish_test();
  end
end

initial begin
  if (test_selected("race_channel")) begin
    wait_ready();
    test_race_channel();
    st_finish_report();
    finish_test();
  end
end

initial begin
  if (test_selected("race_cons_overwrite")) begin
    wait_ready();
    test_race_cons_overwrite();
    st_finish_report();
    finish_test();
  end
end

initial begin
  if (test_selected("race_errlog")) begin
    wait_ready();
    test_race_errlog();
    st_finish_report();
    finish_test();
  end
end

initial begin
  if (test_selected("race_commit_remap")) begin
    wait_ready();
    test_race_commit_remap();
    st_finish_report();
    finish_test();
  end
end
