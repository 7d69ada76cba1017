// ============================================================================
// race_random.svh : random register races under the target-3 fault mix
// ============================================================================

// ----------------------------------------------------------------------------
// Bursts with the fault mix
// ----------------------------------------------------------------------------

// 2% each of truncated, CRC-corrupt, reordered and duplicated bursts. The
// others, the originals of duplicates and the reordered ones are intact.
task automatic rr_bursts(int count, logic [7:0] channels, ref hly_stash_burst intact[$]);
  hly_stash_burst held[PORT_CHANNELS];
  hly_stash_burst burst;
  int channel;
  int roll;
  for (int i = 0; i < count; i++) begin
    do channel = pick(0, PORT_CHANNELS - 1); while (!channels[channel]);
    burst = st_burst(channel, rt_seq[channel], st_random_length());
    rt_seq[channel]++;
    burst.idle_before = pick(0, 99) < 20 ? pick(1, 30) : 0;
    roll = pick(0, 99);
    if (roll < 2) begin
      add_stash_fault(burst, STASH_TRUNC);
    end else if (roll < 4) begin
      add_stash_fault(burst, STASH_CRC);
    end else if (roll < 6 && held[channel] == null) begin
      held[channel] = burst;
      intact.push_back(burst);
      continue;
    end else if (roll < 8) begin
      intact.push_back(burst);
      st_send(burst);
      burst = burst.copy();
      burst.idle_before = 0;
    end else begin
      intact.push_back(burst);
    end
    st_send(burst);
    if (held[channel] != null) begin
      st_send(held[channel]);
      held[channel] = null;
    end
    while (u_stash.pending() > 6) @(posedge clk);
  end
  for (int c = 0; c < PORT_CHANNELS; c++) if (held[c] != null) st_send(held[c]);
endtask

// ----------------------------------------------------------------------------
// Register races
// ----------------------------------------------------------------------------

task automatic rr_ring_toggle(int ring);
  st_ring_off(ring);
  wait_cycles(pick(0, 3) == 0 ? 0 : pick(1, 300));
  st_ring(ring, st_ring_base[ring], ring + 1, pick(0, 2), 8'b0000_1111);
endtask

task automatic rr_consumer(int ring);
  logic [31:0] value;
  logic err;
  longint done;
  reg_read(16'h400 + 16'(32 * ring), value);
  if (!value[0]) return;
  if (pick(0, 1) == 0) begin
    reg_read(16'h40C + 16'(32 * ring), value);
    st_poll_retired("random consumer");
    rt_cons_write(ring, value, err, done);
  end else begin
    rt_nibble(ring, err, done);
  end
endtask

task automatic rr_action(int round);
  case (pick(0, 4))
    0: rr_ring_toggle(pick(0, 1));
    1: rt_channel_race(pick(0, 3));
    2: rt_window_race(round);
    default: repeat (pick(1, 6)) rr_consumer(pick(0, 1));
  endcase
endtask

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------

// The count is exact. The first entry is the model's unless two sources
// logged so close together that their order is open, and then it must be
// one of the causes the model logged.
task automatic rr_check_log(string what);
  logic [31:0] info;
  logic [31:0] addr;
  logic [31:0] count;
  logic err;
  wait_cycles(20);
  u_apb.read(16'h030, info, err);
  u_apb.read(16'h034, addr, err);
  u_apb.read(16'h03C, count, err);
  if (count !== 32'(hly_model_stash_errlog(3))) begin
    tb_fail($sformatf("%s: ERRLOG_COUNT 0x%08h, expected 0x%08h", what, count,
                      hly_model_stash_errlog(3)));
  end
  if (info === 32'(hly_model_stash_errlog(0)) && addr === 32'(hly_model_stash_errlog(1))) return;
  if (!info[31] || !hly_model_stash_log_causes()[info[4:0]]) begin
    tb_fail($sformatf("%s: ERRLOG_INFO 0x%08h, expected 0x%08h or another cause of 0x%08h", what,
                      info, hly_model_stash_errlog(0), hly_model_stash_log_causes()));
  end else begin
    $display("%s: first log entry cause %0d, the model's order gives cause %0d", what, info[4:0],
             hly_model_stash_errlog(0) & 'h1F);
  end
endtask

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------

task automatic test_race_random();
  int episodes = 8;
  int first;
  int lost;
  int lost_to_races = 0;
  int reason;
  string what;
  hly_stash_burst intact[$];
  bit flipping;
  logic [31:0] value;
  void'($value$plusargs("EPISODES=%d", episodes));

  st_setup(1'b0);
  st_ring(0, ST_RING0_MB, 1, pick(0, 2), 8'b0000_1111);
  st_ring(1, ST_RING1_MB, 2, pick(0, 2), 8'b0000_1111);
  for (int c = 0; c < 4; c++) begin
    rt_seq[c] = $urandom;
    st_channel(c, rt_seq[c], 1'b1);
  end
  rt_hosts_start();
  flipping = 1'b1;
  fork
    while (flipping) begin
      st_flip_random();
      wait_cycles(pick(100, 400));
    end
  join_none

  for (int episode = 0; episode < episodes; episode++) begin
    what = $sformatf("race random episode %0d", episode);
    st_errlog_clear();
    rc_begin();
    fork
      rr_bursts(40, 8'b0000_1111, intact);
      repeat (pick(1, 3)) begin
        rt_wait_taken(pick(1, 12));
        rr_action(episode);
      end
    join
    rc_resolve(what);
    for (int ring = 0; ring < 2; ring++) begin
      reg_read(16'h400 + 16'(32 * ring), value);
      if (value[0]) st_consume(ring, 256, what);
    end
    st_check_regs(what);
    rr_check_log(what);
  end

  // Every intact burst has its record, and one that is not stored was
  // dropped for a reason that a register write gives
  foreach (intact[i]) begin
    if (intact[i].index < 0) begin
      tb_fail($sformatf("race random: intact %s has no record", intact[i].describe()));
      continue;
    end
    if (hly_model_stash_field(intact[i].index, FIELD_STORED)) continue;
    reason = hly_model_stash_field(intact[i].index, FIELD_REASON);
    if (reason inside {1, 6, 7, 8, 9, 10}) lost_to_races++;
    else tb_fail($sformatf("race random: intact %s dropped for reason %0d", intact[i].describe(), reason));
  end

  // A steady configuration loses no intact burst
  for (int ring = 0; ring < 2; ring++) begin
    reg_read(16'h400 + 16'(32 * ring), value);
    if (!value[0]) st_ring(ring, st_ring_base[ring], ring + 1, 0, 8'b0000_1111);
  end
  dt_set_window(ST_WIN_RING0, st_ring_win_ctrl(0, 1'b0, ST_RING_PART), ST_RING0_MB, ST_RING0_MB,
                dt_win_remap[ST_WIN_RING0]);
  dt_set_window(ST_WIN_RING1, st_ring_win_ctrl(1, 1'b0, ST_RING_PART), ST_RING1_MB, ST_RING1_MB + 1,
                dt_win_remap[ST_WIN_RING1]);
  commit_windows(50_000);
  for (int c = 0; c < 4; c++) begin
    rt_seq[c] = $urandom;
    st_resync(c, rt_seq[c]);
  end
  st_errlog_clear();
  first = hly_model_stash_count();
  intact.delete();
  for (int i = 0; i < 48; i++) begin
    intact.push_back(st_burst(i % 4, rt_seq[i%4], st_random_length()));
    rt_seq[i%4]++;
    st_send(intact[$]);
    while (u_stash.pending() > 6) @(posedge clk);
  end
  st_wait_quiet(200_000, "race random steady");
  flipping = 1'b0;
  rt_hosts_stop();
  lost = 0;
  foreach (intact[i]) begin
    if (intact[i].index < 0 || !hly_model_stash_field(intact[i].index, FIELD_STORED)) lost++;
  end
  if (lost != 0) tb_fail($sformatf("race random steady: %0d of 48 intact bursts not stored", lost));
  rc_check_records(first, hly_model_stash_count() - 1, "race random steady");
  for (int ring = 0; ring < 2; ring++) st_consume(ring, 256, "race random steady");
  st_check_regs("race random steady");
  st_check_errlog("race random steady");

  $display("race random: %s", st_summary(0, hly_model_stash_count() - 1));
  $display("race random: %0d episodes, %0d writes raced bursts, %0d intact bursts dropped by the races",
           rc_episodes, rc_ambiguous, lost_to_races);
  $display("race random: %0d SRAM bit errors injected", st_flipped.num());
  if (rc_ambiguous == 0) tb_fail("race random: no write met a burst in flight");
endtask

initial begin
  if (test_selected("race_random")) begin
    wait_ready();
    test_race_random();
    st_finish_report();
    finish_test();
  end
end
