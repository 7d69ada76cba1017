// ============================================================================
// tb_slice_tests.svh : slice unit test sequences
// ============================================================================

// ============================================================================
// Tasks of the directed tests
// ============================================================================

int unsigned next_set = 0;

// A set that no earlier sequence of this test has used
function automatic int unsigned fresh_set();
  int unsigned set;
  set      = (next_set * 5 + 3) % SETS;
  next_set = next_set + 1;
  if (next_set > SETS) $fatal(1, "%s: out of fresh sets", test_name);
  return set;
endfunction

function automatic la_t fresh_line(input int unsigned set, input logic stash = 1'b0,
                                   input part_t part = 3'd0);
  la_t la;
  la = line_at(set, LTAG_W'({$urandom, $urandom}));
  add_line(la, stash, part, 1'b0);
  return la;
endfunction

function automatic int unsigned reads_of(input la_t la);
  return u_mem.reads_of.exists(la) ? u_mem.reads_of[la] : 0;
endfunction

function automatic logic logged(input hly_err_cause_e cause, input la_t la);
  foreach (err_log[idx]) begin
    if (err_log[idx].cause == cause && err_log[idx].addr[PA_W-1:LINE_OFF_W] == la) return 1'b1;
  end
  return 1'b0;
endfunction

// Flip one bit of one data word in every way of a set
task automatic flip_word_all_ways(input int unsigned set, input int unsigned word,
                                  input int unsigned bit_idx);
  for (int unsigned way = 0; way < WAYS; way++) begin
    u_dut.inject_data_flip(set, way, 64 * word + bit_idx);
  end
endtask

// Wait for the answers of a line, for at most a number of cycles
function automatic logic line_busy(input la_t la);
  foreach (pending[key]) if (pending[key].la == la) return 1'b1;
  foreach (host_q[idx]) if (host_q[idx].req.la == la) return 1'b1;
  foreach (stash_q[idx]) if (stash_q[idx].req.la == la) return 1'b1;
  return 1'b0;
endfunction

task automatic wait_answered_within(input la_t la, input int unsigned limit, output logic done);
  done = 1'b0;
  for (int unsigned count = 0; count < limit && !done; count++) begin
    @(posedge clk);
    done = !line_busy(la);
  end
endtask

// Cycles left of a bound counted from a start cycle
function automatic int unsigned remaining(input longint start, input int unsigned bound);
  return cycle - start < bound ? int'(bound - (cycle - start)) : 0;
endfunction

// Request and its response cycle, for the latency check
task automatic timed_read(input la_t la, output longint taken, output longint answered_at);
  src_t src;
  tag_t tag;
  int   key;
  send(la, OP_READ);
  src = line_src[la];
  while (!(host_valid && host_ready && host_req.la == la)) @(posedge clk);
  tag   = host_req.tag;
  taken = cycle;
  key   = src * 256 + tag;
  @(posedge clk);
  while (!(rsp_valid && rsp.src == src && rsp.tag == tag)) @(posedge clk);
  answered_at = cycle;
endtask

// ============================================================================
// Random mixes
// ============================================================================

task automatic test_random();
  make_pools(12, 20, 4);
  random_traffic(6000);
  drain();
  sweep();
endtask

task automatic test_collide_line();
  make_pools(1, 3, 0, 9);
  make_pools(1, 0, 2, 20);
  u_mem.rd_delay_min = 20;
  u_mem.rd_delay_max = 200;
  host_valid_pct = 100;
  random_traffic(3000, 25, 2);
  drain();
  sweep();
endtask

task automatic test_collide_set();
  make_pools(1, 26, 6, 17);
  random_traffic(5000, 20, 3);
  drain();
  sweep();
endtask

// ============================================================================
// Resource limits
// ============================================================================

// Stash reads fill their 24 MSHRs first, then host reads must reach the
// reserve of 8
task automatic test_mshr_full();
  la_t stash_misses[$];
  la_t host_misses [$];
  u_mem.rd_delay_min = 600;
  u_mem.rd_delay_max = 700;
  u_mem.rd_ready_pct = 100;
  for (int unsigned index = 0; index < 40; index++) begin
    stash_misses.push_back(fresh_line(index % SETS, 1'b1));
    host_misses.push_back(fresh_line((index + 40) % SETS, 1'b0));
  end
  stash_valid_pct = 100;
  host_valid_pct  = 100;
  fork
    foreach (stash_misses[idx]) send(stash_misses[idx], OP_READ);
    begin
      wait_cycles(150);
      foreach (host_misses[idx]) send(host_misses[idx], OP_READ);
    end
  join
  drain();
  $display(
      "%s: most reads in flight: stash %0d, host %0d, total %0d, host beside a full stash pool %0d",
      test_name, u_mem.max_stash, u_mem.max_host, u_mem.max_total, u_mem.max_host_with_stash_full);
  if (u_mem.max_stash != STASH_MSHRS)
    fail($sformatf("stash reads in flight peaked at %0d, expected %0d", u_mem.max_stash, STASH_MSHRS
         ));
  if (u_mem.max_host_with_stash_full != HOST_RD_MSHRS) begin
    fail($sformatf(
         "host reads beside a full stash pool peaked at %0d, expected %0d",
         u_mem.max_host_with_stash_full,
         HOST_RD_MSHRS
         ));
  end
  if (u_mem.max_total > MSHRS) fail($sformatf("%0d reads in flight", u_mem.max_total));

  // Then a random mix with both classes missing
  u_mem.rd_delay_min = 100;
  u_mem.rd_delay_max = 300;
  make_pools(16, 6, 6, 1);
  random_traffic(3000, 40);
  drain();
  sweep();
endtask

// Secondary misses to a few lines fill the pending buffer
task automatic test_pend_full();
  la_t   lines[$];
  mask_t mask;
  for (int unsigned index = 0; index < 4; index++) lines.push_back(fresh_line(fresh_set()));
  u_mem.rd_delay_min = 300;
  u_mem.rd_delay_max = 400;
  host_valid_pct = 100;
  for (int unsigned round = 0; round < 3; round++) begin
    for (int unsigned index = 0; index < 48; index++) begin
      mask = random_mask();
      case ($urandom_range(
          3
      ))
        0:       send(lines[index%4], OP_WRITE, mask, random_line());
        1:       send(lines[index%4], OP_BYP_READ);
        default: send(lines[index%4], OP_READ);
      endcase
    end
    drain();
  end

  // 48 requests on 4 lines during one fill time overflow the 16 pending
  // entries, so the host input must have pushed back
  $display("%s: host input held for %0d cycles", test_name, host_stall_cycles);
  if (host_stall_cycles == 0) fail("host input never held with the pending buffer full");
  make_pools(4, 4, 4, 30);
  u_mem.rd_delay_min = 100;
  u_mem.rd_delay_max = 300;
  random_traffic(2000, 20, 2);
  drain();
  sweep();
endtask

// Dirty evictions with slow acknowledgements fill the write-back buffer
task automatic test_wbb_full();
  for (int unsigned set_idx = 0; set_idx < 6; set_idx++) begin
    int unsigned set;
    set = fresh_set();
    for (int unsigned index = 0; index < 5; index++) void'(fresh_line(set, 1'b0, 3'd3));
  end
  u_mem.wr_delay_min = 300;
  u_mem.wr_delay_max = 600;
  u_mem.wr_ready_pct = 40;
  host_valid_pct = 100;
  random_traffic(3000, 0, 0);
  drain();
  $display("%s: most write-backs in flight %0d", test_name, u_mem.max_writes);
  if (u_mem.max_writes != WBB_ENTRIES) begin
    fail($sformatf(
         "write-backs in flight peaked at %0d, the buffer holds %0d", u_mem.max_writes, WBB_ENTRIES
         ));
  end
  sweep();
endtask

// ============================================================================
// ECC
// ============================================================================

// Single-bit errors at fresh places only, so no code word holds two
task automatic test_ecc_single();
  logic        data_done [int];
  logic        tag_done  [int];
  logic        state_done[int];
  int unsigned set;
  int unsigned way;
  int unsigned word;
  int unsigned flips;
  allow_ecc_corr = 1'b1;
  cfg.scrub_interval <= 24'd300;
  make_pools(10, 14, 2);
  flips = 0;
  fork
    random_traffic(6000);
    begin
      while (sent_count < 5800) begin
        wait_cycles($urandom_range(10, 30));
        set  = $urandom_range(SETS - 1);
        way  = $urandom_range(WAYS - 1);
        word = $urandom_range(7);
        case ($urandom_range(
            2
        ))
          0:
          if (!data_done.exists((set * WAYS + way) * 8 + word)) begin
            data_done[(set*WAYS+way)*8+word] = 1'b1;
            if ($urandom_range(7) == 0)
              u_dut.inject_data_flip(set, way, 512 + 8 * word + $urandom_range(7));
            else u_dut.inject_data_flip(set, way, 64 * word + $urandom_range(63));
            flips++;
          end
          1:
          if (!tag_done.exists(set * WAYS + way)) begin
            tag_done[set*WAYS+way] = 1'b1;
            u_dut.inject_tag_flip(set, way, $urandom_range(LTAG_W + PART_W - 1));
            flips++;
          end
          default:
          if (!state_done.exists(set)) begin
            state_done[set] = 1'b1;
            u_dut.inject_state_flip(set, $urandom_range(WAYS * 5 - 1));
            flips++;
          end
        endcase
      end
    end
  join
  drain();
  sweep();
  $display("%s: %0d single-bit flips, %0d corrections reported", test_name, flips, log_seen);
  if (log_seen == 0) fail("no corrected error reported");
endtask

// Two flips in one data word: SLVERR, then poisoned until a full-line write
task automatic test_ecc_double();
  la_t         la;
  int unsigned set;
  line_t       data;
  allow_any_err_log = 1'b1;
  for (int unsigned round = 0; round < 6; round++) begin
    set = fresh_set();
    la  = fresh_line(set);
    if (round % 2 == 0) send(la, OP_READ);
    else send(la, OP_WRITE, random_mask(), random_line());
    drain();

    flip_word_all_ways(set, round % 8, 3);
    flip_word_all_ways(set, round % 8, 40);
    send(la, OP_READ, '1, '0, EXPECT_SLVERR, 1'b0);
    drain();
    if (!logged(ERR_ECC_UNCORR, la)) fail($sformatf("no ERR_ECC_UNCORR for line %h", la));

    // Dirty bytes of a poisoned line are lost
    image_known[la] = '0;
    send(la, OP_READ, '1, '0, EXPECT_SLVERR, 1'b0);
    send(la, OP_BYP_READ, '1, '0, EXPECT_SLVERR, 1'b0);
    drain();
    data = random_line();
    send(la, OP_WRITE, '1, data);
    send(la, OP_READ);
    drain();
  end
  foreach (err_log[idx]) begin
    if (!(err_log[idx].cause inside {ERR_ECC_UNCORR, ERR_POISON_READ, ERR_ECC_CORR})) begin
      fail($sformatf("unexpected error %s", err_log[idx].cause.name()));
    end
  end
endtask

// A correction write must not undo a write of the same line that follows
// the correcting read
task automatic test_corr_race();
  la_t         la;
  int unsigned set;
  mask_t       mask;
  allow_ecc_corr = 1'b1;
  host_valid_pct = 100;

  // Hit: read that corrects, then a write right behind it
  for (int unsigned round = 0; round < 8; round++) begin
    set = fresh_set();
    la  = fresh_line(set);
    send(la, OP_READ);
    drain();
    flip_word_all_ways(set, round % 8, 5 + round);
    mask = '0;
    mask[8*(round%8)+:8] = 8'hFF;
    mask |= random_mask();
    send(la, OP_READ);
    send(la, OP_WRITE, mask, random_line());
    send(la, OP_READ);
    drain();
    send(la, OP_READ);
    drain();
  end

  // Miss: replayed reads correct while a parked write waits behind them
  u_mem.rd_delay_min = 60;
  u_mem.rd_delay_max = 60;
  for (int unsigned round = 0; round < 8; round++) begin
    set = fresh_set();
    la = fresh_line(set);
    mask = '0;
    mask[0+:16] = '1;
    mask |= random_mask();
    fork
      begin
        send(la, OP_READ);
        send(la, OP_READ);
        send(la, OP_READ);
        send(la, OP_READ);
        send(la, OP_WRITE, mask, random_line());
        send(la, OP_READ);
      end
      begin
        while (!(fill_valid && u_mem.rd_la[fill.id] == la)) @(posedge clk);
        wait_cycles(2 + round);
        flip_word_all_ways(set, 0, 11);
        flip_word_all_ways(set, 1, 22);
      end
    join
    drain();
    send(la, OP_READ);
    drain();
  end
endtask

// Single-bit errors in the tag and state of dirty lines lose nothing
task automatic test_tagstate_dirty();
  la_t         dirty[$];
  int unsigned sets [$];
  allow_ecc_corr = 1'b1;
  for (int unsigned set_idx = 0; set_idx < 8; set_idx++) begin
    sets.push_back(fresh_set());
    for (int unsigned index = 0; index < 10; index++) begin
      dirty.push_back(fresh_line(sets[$]));
      send(dirty[$], OP_WRITE, random_mask(), random_line());
    end
  end
  drain();

  // One flip in every tag entry and in the state word of each set
  foreach (sets[idx]) begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      u_dut.inject_tag_flip(sets[idx], way, (way * 3 + idx) % (LTAG_W + PART_W));
    end
    u_dut.inject_state_flip(sets[idx], (idx * 11) % (WAYS * 5));
  end
  foreach (dirty[idx]) send(dirty[idx], OP_READ);
  drain();

  // Evict them all, then read them back from memory
  foreach (sets[idx]) begin
    for (int unsigned index = 0; index < 20; index++) send(fresh_line(sets[idx]), OP_READ);
  end
  drain();
  foreach (dirty[idx]) send(dirty[idx], OP_READ);
  drain();
  foreach (err_log[idx]) begin
    if (err_log[idx].cause == ERR_TAG_UNCORR)
      fail($sformatf("ERR_TAG_UNCORR at %h", err_log[idx].addr));
  end
endtask

// One tag flip in every way of a set
task automatic flip_tag_all_ways(input int unsigned set, input int unsigned first_bit);
  for (int unsigned way = 0; way < WAYS; way++) begin
    u_dut.inject_tag_flip(set, way, (first_bit + way) % (LTAG_W + PART_W));
  end
endtask

// A corrected entry is written back in place, so a second flip in the same
// code word is again a single-bit error. Without the write-back it would be
// a double-bit error: SLVERR for data, a lost dirty line for tag and state.
task automatic test_ecc_fixback();
  la_t         la;
  int unsigned set;
  int unsigned corr_before;
  allow_ecc_corr = 1'b1;
  host_valid_pct = 100;

  // Data words
  for (int unsigned round = 0; round < 8; round++) begin
    set = fresh_set();
    la  = fresh_line(set);
    if (round % 2 == 0) send(la, OP_READ);
    else send(la, OP_WRITE, random_mask(), random_line());
    drain();
    corr_before = log_seen;
    flip_word_all_ways(set, round, 3 + round);
    send(la, OP_READ, '1, '0, EXPECT_OKAY, 1'b0);
    drain();
    if (log_seen == corr_before) fail($sformatf("line %h: first data flip not reported", la));
    flip_word_all_ways(set, round, 60 - 2 * round);
    send(la, OP_READ, '1, '0, EXPECT_OKAY, 1'b0);
    drain();
  end

  // Tag entries of a dirty line
  for (int unsigned round = 0; round < 8; round++) begin
    set = fresh_set();
    la  = fresh_line(set);
    send(la, OP_READ);
    send(la, OP_WRITE, '1, random_line());
    drain();
    corr_before = log_seen;
    flip_tag_all_ways(set, round);
    send(la, OP_READ);
    drain();
    if (log_seen == corr_before) fail($sformatf("line %h: first tag flip not reported", la));
    flip_tag_all_ways(set, round + 5);
    send(la, OP_READ);
    drain();
  end

  // State entries of a set with a dirty line
  for (int unsigned round = 0; round < 8; round++) begin
    set = fresh_set();
    la  = fresh_line(set);
    send(la, OP_READ);
    send(la, OP_WRITE, '1, random_line());
    drain();
    corr_before = log_seen;
    u_dut.inject_state_flip(set, (round * 9) % (WAYS * 5));
    send(la, OP_READ);
    drain();
    if (log_seen == corr_before) fail($sformatf("line %h: first state flip not reported", la));
    u_dut.inject_state_flip(set, (round * 9 + 37) % (WAYS * 5));
    send(la, OP_READ);
    drain();
  end

  // Nothing may have been lost or found uncorrectable
  foreach (err_log[idx]) begin
    if (err_log[idx].cause != ERR_ECC_CORR)
      fail($sformatf("unexpected error %s at %h", err_log[idx].cause.name(), err_log[idx].addr));
  end
endtask

// ============================================================================
// Miss handling
// ============================================================================

// A bypass read miss with parked reads, then with a parked write that must
// re-arm the MSHR
task automatic test_replay_rearm();
  la_t la;
  u_mem.rd_delay_min = 150;
  u_mem.rd_delay_max = 150;
  host_valid_pct = 100;
  for (int unsigned round = 0; round < 6; round++) begin
    la = fresh_line(fresh_set());
    send(la, OP_BYP_READ);
    send(la, OP_READ);
    send(la, OP_READ);
    drain();
    if (reads_of(la) != 1)
      fail($sformatf("line %h: %0d memory reads for three parked reads", la, reads_of(la)));

    la = fresh_line(fresh_set());
    send(la, OP_BYP_READ);
    send(la, OP_READ);
    send(la, OP_WRITE, random_mask(), random_line());
    send(la, OP_READ);
    send(la, OP_BYP_READ);
    drain();
    if (reads_of(la) > 2)
      fail($sformatf("line %h: %0d memory reads, at most 2 expected", la, reads_of(la)));
    send(la, OP_READ);

    la = fresh_line(fresh_set());
    send(la, OP_CONSUME);
    send(la, OP_READ);
    send(la, OP_READ);
    send(la, OP_WRITE, random_mask(), random_line());
    send(la, OP_READ);
    drain();

    // A bypass write parked behind a bypass read miss
    la = fresh_line(fresh_set());
    send(la, OP_BYP_READ);
    send(la, OP_BYP_WRITE, random_mask(), random_line());
    send(la, OP_BYP_READ);
    send(la, OP_READ);
    drain();

    // A read miss in a partition with no ways installs nothing either
    la = fresh_line(fresh_set(), 1'b0, 3'd7);
    send(la, OP_READ);
    send(la, OP_READ);
    send(la, OP_WRITE, round % 2 == 0 ? '1 : random_mask(), random_line());
    send(la, OP_READ);
    send(la, OP_BYP_READ);
    drain();
  end
  sweep();
endtask

// Bypass reads of one line parked on one miss are all served by its fill
task automatic test_byp_one_fill();
  la_t la;
  u_mem.rd_delay_min = 200;
  u_mem.rd_delay_max = 200;
  host_valid_pct = 100;
  for (int unsigned round = 0; round < 8; round++) begin
    la = fresh_line(fresh_set(), 1'b0, round % 4 == 3 ? 3'd7 : 3'd0);
    for (int unsigned index = 0; index < 3 + round; index++) send(la, OP_BYP_READ);
    send(la, OP_READ);
    drain();
    if (reads_of(la) != 1) begin
      fail($sformatf("line %h: %0d memory reads for %0d parked reads", la, reads_of(la), 4 + round
           ));
    end
  end
endtask

// A line evicted twice leaves two write-back entries, the newer wins
task automatic test_evict_twice();
  la_t         line_x;
  la_t         line_y;
  int unsigned set;
  u_mem.wr_delay_min = 800;
  u_mem.wr_delay_max = 1000;
  u_mem.wr_ready_pct = 100;
  host_valid_pct = 100;
  for (int unsigned round = 0; round < 6; round++) begin
    set    = fresh_set();
    line_x = fresh_line(set, 1'b0, 3'd3);
    line_y = fresh_line(set, 1'b0, 3'd3);
    // X dirty and evicted by Y, then X again and evicted again behind the
    // first write-back, whose B is still far off
    send(line_x, OP_WRITE, '1, random_line());
    wait_answered(line_x);
    send(line_y, OP_READ);
    wait_answered(line_y);
    if (round % 2 == 0) send(line_x, OP_WRITE, '1, random_line());
    else send(line_x, OP_WRITE, random_mask(), random_line());
    wait_answered(line_x);
    send(line_y, OP_READ);
    wait_answered(line_y);
    send(line_x, OP_READ);
    wait_answered(line_x);
    send(line_x, OP_READ);
    drain();
    send(line_y, OP_READ);
    wait_answered(line_y);
    send(line_x, OP_READ);
    drain();
    if (!u_mem.writes_of.exists(line_x) || u_mem.writes_of[line_x] < 2) begin
      fail($sformatf("line %h written back fewer than two times", line_x));
    end
  end
endtask

// Write-back entries are taken by installing ops only: full-line stash
// writes go on while 18 host read misses wait on held fills. Had each miss
// reserved a write-back entry, all 16 would be held. The stash keeps at
// least 6 MSHRs of its pool, so reserving one per lookup cannot block it.
task automatic test_wbb_install_only();
  int unsigned sets    [$];
  la_t         victims [$];
  la_t         installs[$];
  longint      start;
  logic        done;
  for (int unsigned index = 0; index < 20; index++) begin
    sets.push_back(fresh_set());
    victims.push_back(fresh_line(sets[$], 1'b0, 3'd3));
    send(victims[$], OP_WRITE, '1, random_line());
  end
  drain();

  u_mem.hold_fills = 1'b1;
  for (int unsigned index = 0; index < 18; index++) send(fresh_line(fresh_set()), OP_READ);
  wait_cycles(200);
  for (int unsigned index = 0; index < 40; index++)
    installs.push_back(fresh_line(sets[index%20], 1'b1, 3'd3));
  start = cycle;
  fork
    foreach (installs[idx]) send(installs[idx], OP_WRITE, '1, random_line());
  join_none
  foreach (installs[idx]) begin
    wait_answered_within(installs[idx], 4000, done);
    if (!done || cycle - start > 4000) begin
      fail($sformatf(
           "%0d cycles after the first full-line stash write, not all are answered while fills are held",
           cycle - start
           ));
      break;
    end
  end
  u_mem.hold_fills = 1'b0;
  wait fork;
  u_mem.hold_fills = 1'b0;
  drain();
  sweep();
endtask

// A superseded entry stays visible until its B. A read takes memory, then
// the older entry, then the newer. A design may also hold the read until
// the B, so the acknowledgements are held for a bounded time only.
task automatic test_superseded();
  la_t         la;
  mask_t       older;
  mask_t       newer;
  int unsigned served_early;
  logic        early;
  u_mem.wr_ready_pct = 100;
  u_mem.wr_delay_min = 300;
  u_mem.wr_delay_max = 400;
  host_valid_pct = 100;
  served_early = 0;
  for (int unsigned round = 0; round < 9; round++) begin
    la    = fresh_line(fresh_set());
    older = random_mask();
    case (round % 3)
      0: newer = ~older;
      1: newer = random_mask();
      default: newer = '1;
    endcase
    u_mem.hold_acks = 1'b1;
    send(la, OP_BYP_WRITE, older, random_line());
    while (!(u_mem.writes_of.exists(la))) @(posedge clk);
    send(la, OP_BYP_WRITE, newer, random_line());
    wait_answered(la);
    send(la, OP_READ);
    send(la, OP_BYP_READ);
    wait_answered_within(la, 400, early);
    if (early) served_early++;
    u_mem.hold_acks = 1'b0;
    drain();
    send(la, OP_READ);
    drain();
  end
  $display("%s: %0d of 9 reads served before the older entry's B", test_name, served_early);

  // Three entries: the first acknowledged, the second in flight, the third
  // waiting when the read comes
  for (int unsigned round = 0; round < 6; round++) begin
    la = fresh_line(fresh_set());
    u_mem.hold_acks = 1'b1;
    send(la, OP_BYP_WRITE, random_mask(), random_line());
    while (!u_mem.writes_of.exists(la)) @(posedge clk);
    send(la, OP_BYP_WRITE, random_mask(), random_line());
    wait_answered(la);
    u_mem.hold_acks = 1'b0;
    while (u_mem.writes_of[la] < 2) @(posedge clk);
    send(la, OP_BYP_WRITE, round % 2 == 0 ? random_mask() : '1, random_line());
    wait_answered(la);
    send(la, OP_READ);
    if (round % 3 == 0) send(la, OP_WRITE, random_mask(), random_line());
    send(la, OP_BYP_READ);
    drain();
    send(la, OP_READ);
    drain();
  end

  // The third write arrives around the time the second entry leaves, swept
  // over a few cycles of offset from the first entry's B, with the memory
  // write port mostly not ready
  u_mem.wr_ready_pct = 25;
  for (int unsigned offset = 0; offset < 12; offset++) begin
    la = fresh_line(fresh_set(), 1'b0, offset % 3 == 0 ? 3'd7 : 3'd0);
    u_mem.hold_acks = 1'b1;
    send(la, OP_BYP_WRITE, random_mask(), random_line());
    while (!u_mem.writes_of.exists(la)) @(posedge clk);
    send(la, OP_BYP_WRITE, random_mask(), random_line());
    wait_answered(la);
    wait_cycles(u_mem.wr_delay_max);
    u_mem.hold_acks = 1'b0;
    wait_cycles(offset);
    send(la, OP_BYP_WRITE, random_mask(), random_line());
    send(la, OP_BYP_READ);
    send(la, OP_READ);
    drain();
  end
endtask

// Two reads that overlay a partial write-back entry park in the pending
// buffer, the second behind the first, in twice as many rounds as the buffer
// has entries. Every entry must come back: half the buffer's worth of
// secondary misses is then taken while one fill is outstanding.
task automatic test_ovl_reuse();
  la_t    la;
  logic   early;
  longint start;
  longint took;
  u_mem.wr_ready_pct = 100;
  u_mem.wr_delay_min = 100;
  u_mem.wr_delay_max = 200;
  host_valid_pct = 100;
  for (int unsigned round = 0; round < 2 * PEND_ENTRIES; round++) begin
    la = fresh_line(fresh_set());
    u_mem.hold_acks = 1'b1;
    send(la, OP_BYP_WRITE, random_mask(), random_line());
    while (!u_mem.writes_of.exists(la)) @(posedge clk);
    send(la, OP_READ);
    send(la, round % 2 == 0 ? OP_READ : OP_BYP_READ);
    wait_answered_within(la, 400, early);
    u_mem.hold_acks = 1'b0;
    drain();
  end

  // Secondary misses behind one slow fill
  u_mem.rd_delay_min = 400;
  u_mem.rd_delay_max = 400;
  la = fresh_line(fresh_set());
  start = cycle;
  for (int unsigned idx = 0; idx <= PEND_ENTRIES / 2; idx++) send(la, OP_READ);
  while (host_q.size() != 0 || host_valid) @(posedge clk);
  took = cycle - start;
  $display("%s: %0d reads of one line taken in %0d cycles", test_name, PEND_ENTRIES / 2 + 1, took);
  if (took >= 400) fail($sformatf("secondary misses held %0d cycles behind a 400-cycle fill", took));
  drain();
  test_pend_full();
endtask

// ============================================================================
// Poison
// ============================================================================

// A partial write that meets a poisoned line sends only its own bytes
task automatic test_poison_partial();
  la_t   la;
  mask_t mask;
  line_t data;
  logic  seen;
  allow_any_err_log = 1'b1;
  for (int unsigned round = 0; round < 6; round++) begin
    la = fresh_line(fresh_set());
    u_mem.rd_err[la] = 1'b1;
    if (round % 2 == 0) begin
      send(la, OP_READ, '1, '0, EXPECT_SLVERR, 1'b0);
      drain();
      if (!logged(ERR_MEM_RD, la) && !logged(ERR_POISON_READ, la))
        fail($sformatf("failed fill of %h not logged", la));
      send(la, OP_READ, '1, '0, EXPECT_SLVERR, 1'b0);
      drain();
    end
    mask = random_mask();
    mask[63] = 1'b0;
    data = random_line();
    u_mem.all_writes.delete();
    send(la, OP_WRITE, mask, data, EXPECT_EITHER, 1'b0);
    drain();

    seen = 1'b0;
    foreach (u_mem.all_writes[idx]) begin
      if (u_mem.all_writes[idx].la != la) continue;
      if ((u_mem.all_writes[idx].mask & ~mask) != '0) begin
        fail($sformatf("line %h: write-back carries bytes beyond the partial write", la));
      end
      for (int unsigned byte_idx = 0; byte_idx < MASK_W; byte_idx++) begin
        if (u_mem.all_writes[idx].mask[byte_idx] && u_mem.all_writes[idx].data[8*byte_idx+:8] !== data[8*byte_idx+:8]) begin
          fail($sformatf("line %h: written-back byte %0d differs from the write", la, byte_idx));
        end
      end
      if (u_mem.all_writes[idx].mask == mask) seen = 1'b1;
    end
    if (!seen) fail($sformatf("line %h: the partial write's bytes never reached memory", la));

    send(la, OP_READ, '1, '0, EXPECT_SLVERR, 1'b0);
    drain();
    send(la, OP_WRITE, '1, random_line());
    send(la, OP_READ, '1, '0, EXPECT_OKAY, 1'b0);
    drain();
  end
endtask

// Random traffic with failing fills and failing write-backs
task automatic test_mem_err();
  allow_any_err_log = 1'b1;
  make_pools(12, 16, 4);
  foreach (host_lines[idx]) begin
    if ($urandom_range(9) == 0) u_mem.rd_err[host_lines[idx]] = 1'b1;
    else if ($urandom_range(9) == 0) u_mem.wr_err[host_lines[idx]] = 1'b1;
  end
  random_traffic(5000);
  drain();
  sweep();
  foreach (err_log[idx]) begin
    if (err_log[idx].cause inside {ERR_MEM_RD, ERR_POISON_READ}) begin
      if (!u_mem.rd_err.exists(err_log[idx].addr[PA_W-1:LINE_OFF_W])) begin
        fail($sformatf(
             "%s logged for line %h, whose fills succeed",
             err_log[idx].cause.name(),
             err_log[idx].addr[PA_W-1:LINE_OFF_W]
             ));
      end
    end else begin
      fail($sformatf("unexpected error %s", err_log[idx].cause.name()));
    end
  end
endtask

// ============================================================================
// Idle read hit latency
// ============================================================================

task automatic test_latency();
  la_t    la;
  longint taken;
  longint answered_at;
  logic   hit_seen;
  rsp_ready_pct  = 100;
  host_valid_pct = 100;
  for (int unsigned round = 0; round < 4; round++) begin
    la = fresh_line(fresh_set());
    send(la, OP_WRITE, '1, random_line());
    drain();
    wait_cycles(50);
    hit_seen = 1'b0;
    fork
      timed_read(la, taken, answered_at);
      begin
        repeat (30) begin
          @(posedge clk);
          if (evt.hit && evt.part == 3'd0) hit_seen = 1'b1;
        end
      end
    join
    if (answered_at - taken != 7)
      fail($sformatf(
           "read hit answered %0d cycles after it was taken, 7 expected", answered_at - taken));
    if (!hit_seen) fail("no hit event for the read hit");
  end
  drain();
endtask

// ============================================================================
// One-way partition and write-back merging
// ============================================================================

longint lock_longest = 0;

// Requests of one line parked behind its fill in the one-way partition 3,
// so that every replay needs the way the fill installed and locked. Poisoned
// rounds drop the line at the first partial write, and the full-line write
// behind it must then install into its own locked way. Line B of the same
// set and partition competes for the way from a number of cycles on.
task automatic lock_round(input int unsigned round, input logic poisoned, input logic with_b,
                          input int unsigned b_offset);
  la_t         line_a;
  la_t         line_b;
  int unsigned set;
  longint      start;
  logic        done;
  expect_e     after_full;
  set    = fresh_set();
  line_a = fresh_line(set, 1'b0, 3'd3);
  line_b = fresh_line(set, 1'b0, 3'd3);
  if (poisoned) u_mem.rd_err[line_a] = 1'b1;

  // B may evict A once A's replays are done, and A then fills again with an
  // error, so A's later reads may answer SLVERR
  after_full = with_b ? EXPECT_EITHER : EXPECT_OKAY;
  start = cycle;
  fork
    if (!poisoned) begin
      if (round % 2 == 0) send(line_a, OP_READ);
      else send(line_a, OP_WRITE, random_mask(), random_line());
      send(line_a, OP_WRITE, random_mask(), random_line());
      send(line_a, OP_READ);
      send(line_a, OP_WRITE, random_mask(), random_line());
      send(line_a, OP_BYP_READ);
      send(line_a, OP_WRITE, random_mask(), random_line());
      send(line_a, OP_READ);
    end else if (round % 2 == 0) begin
      send(line_a, OP_READ, '1, '0, EXPECT_SLVERR, 1'b0);
      send(line_a, OP_WRITE, random_mask(), random_line(), EXPECT_EITHER, 1'b0);
      send(line_a, OP_WRITE, '1, random_line(), EXPECT_OKAY, 1'b0);
      send(line_a, OP_READ, '1, '0, after_full, 1'b0);
      send(line_a, OP_WRITE, random_mask(), random_line(), EXPECT_OKAY, 1'b0);
      send(line_a, OP_READ, '1, '0, after_full, 1'b0);
    end else begin
      send(line_a, OP_READ, '1, '0, EXPECT_SLVERR, 1'b0);
      send(line_a, OP_WRITE, random_mask(), random_line(), EXPECT_EITHER, 1'b0);
      send(line_a, OP_READ, '1, '0, EXPECT_SLVERR, 1'b0);
      send(line_a, OP_WRITE, '1, random_line(), EXPECT_OKAY, 1'b0);
      send(line_a, OP_READ, '1, '0, after_full, 1'b0);
      send(line_a, OP_WRITE, random_mask(), random_line(), EXPECT_OKAY, 1'b0);
      send(line_a, OP_BYP_READ, '1, '0, after_full, 1'b0);
    end
    if (with_b) begin
      wait_cycles(b_offset);
      send(line_b, OP_READ);
      send(line_b, OP_WRITE, random_mask(), random_line());
      send(line_b, OP_READ);
      send(line_b, OP_WRITE, '1, random_line());
      send(line_b, OP_READ);
    end
  join

  // A few fill and write-back round trips at most, far below the watchdog
  wait_answered_within(line_a, remaining(start, 3000), done);
  if (done) wait_answered_within(line_b, remaining(start, 3000), done);
  if (cycle - start > lock_longest) lock_longest = cycle - start;
  if (!done) begin
    fail($sformatf(
         "round %0d: lines %h and %h not answered within 3000 cycles", round, line_a, line_b));
  end
  drain();
  if (poisoned) u_mem.rd_err.delete(line_a);

  // Both lines read back from their final state
  send(line_a, OP_READ, '1, '0, EXPECT_OKAY, 1'b0);
  if (with_b) send(line_b, OP_READ);
  drain();
endtask

task automatic test_model_lock();
  allow_any_err_log  = 1'b1;
  host_valid_pct     = 100;
  u_mem.rd_delay_min = 150;
  u_mem.rd_delay_max = 150;
  u_mem.rd_ready_pct = 100;
  for (int unsigned round = 0; round < 8; round++) lock_round(round, 1'b0, 1'b0, 0);
  for (int unsigned round = 0; round < 16; round++) lock_round(round, 1'b0, 1'b1, round * 12);
  for (int unsigned round = 0; round < 4; round++) lock_round(round, 1'b1, 1'b0, 0);
  for (int unsigned round = 0; round < 12; round++) lock_round(round, 1'b1, 1'b1, round * 16);

  // Random delays over the same sequences
  u_mem.rd_delay_min = 20;
  u_mem.rd_delay_max = 250;
  u_mem.rd_ready_pct = 70;
  for (int unsigned round = 0; round < 8; round++)
    lock_round(round, round % 4 == 3, 1'b1, $urandom_range(200));
  $display("%s: longest round %0d cycles, bound 3000", test_name, lock_longest);
  foreach (err_log[idx]) begin
    if (!(err_log[idx].cause inside {ERR_MEM_RD, ERR_POISON_READ}))
      fail($sformatf("unexpected error %s at %h", err_log[idx].cause.name(), err_log[idx].addr));
  end
endtask

// Memory writes of one line counted at the write channel, with their
// overlap, until stopped
int unsigned merge_writes;
int unsigned merge_in_flight;
int unsigned merge_peak;
logic merge_watch;

task automatic watch_line_writes(input la_t la);
  la_t id_line[int];
  merge_writes    = 0;
  merge_in_flight = 0;
  merge_peak      = 0;
  while (merge_watch) begin
    @(posedge clk);
    if (wr_ack_valid && id_line.exists(wr_ack.id)) begin
      if (id_line[wr_ack.id] == la) merge_in_flight--;
      id_line.delete(wr_ack.id);
    end
    if (mem_wr_valid && mem_wr_ready) begin
      id_line[mem_wr.id] = mem_wr.la;
      if (mem_wr.la == la) begin
        merge_writes++;
        merge_in_flight++;
        if (merge_in_flight > merge_peak) merge_peak = merge_in_flight;
      end
    end
  end
endtask

// Partial bypass writes to a line that misses, each to its own two bytes,
// with polling reads between them and a slow write channel. A line holds
// one write in flight and one waiting, and later writes merge into the
// waiting one, so memory sees about one write per B delay.
task automatic test_wbb_merge();
  la_t         la;
  mask_t       mask;
  part_t       part;
  int unsigned byp_writes;
  longint      start;
  logic        done;
  host_valid_pct     = 100;
  u_mem.wr_delay_min = 400;
  u_mem.wr_delay_max = 400;
  u_mem.wr_ready_pct = 100;
  for (int unsigned round = 0; round < 6; round++) begin
    // Partition 0 with bypass polls, partition 7 (no ways) with both kinds
    part = round % 2 == 0 ? 3'd0 : 3'd7;
    la = fresh_line(fresh_set(), 1'b0, part);
    byp_writes = 48;
    merge_watch = 1'b1;
    start = cycle;
    fork
      watch_line_writes(la);
    join_none
    wait_cycles(1);
    for (int unsigned index = 0; index < byp_writes; index++) begin
      mask = '0;
      mask[2*((index*5+round)%32)+:2] = 2'b11;
      send(la, OP_BYP_WRITE, mask, random_line());
      if (index % (2 + round % 3) == 0) begin
        if (part == 3'd7 && index % 2 == 0) send(la, OP_READ);
        else send(la, OP_BYP_READ);
      end
      if (round >= 4) wait_cycles($urandom_range(40));
    end
    wait_answered_within(la, remaining(start, 6000), done);
    if (!done) fail($sformatf("line %h: requests not answered within 6000 cycles", la));
    $display("%s: round %0d line %h, %0d bypass writes answered in %0d cycles", test_name, round,
             la, byp_writes, cycle - start);
    drain();
    merge_watch = 1'b0;
    wait_cycles(2);
    send(la, OP_BYP_READ);
    drain();

    $display("%s: round %0d, %0d memory writes of the line, at most %0d in flight", test_name,
             round, merge_writes, merge_peak);
    if (merge_peak > 1)
      fail($sformatf("line %h: %0d memory writes in flight at once", la, merge_peak));
    if (merge_writes == 0) fail($sformatf("line %h: no memory write", la));
    if (merge_writes * 4 > byp_writes) begin
      fail($sformatf(
           "line %h: %0d memory writes for %0d bypass writes, merging expected",
           la,
           merge_writes,
           byp_writes
           ));
    end
  end
endtask

// ============================================================================
// Maintenance walks
// ============================================================================

// Cache contents expected by the walk tests. Sets are filled in the order of
// their partitions' way masks (partition 1 in ways 0-3, partition 2 in ways
// 4-15, partition 0 in any) and never beyond them, so no line is evicted and
// the testbench knows which lines are held and which are dirty.
typedef struct {
  logic resident;
  logic dirty;
} walk_line_t;

walk_line_t  walk_state          [ la_t];
la_t         walk_lines          [    $];
int unsigned walk_inval_seen     [PARTS];
longint      walk_longest = 0;

int unsigned walk_lock_waits = 0;

// Cycles in which a set of the walk waits for a way locked for replays
always @(posedge clk) begin
  if (rst_n && walk_watch && evt.inval) walk_inval_seen[evt.part]++;
  if (rst_n && (u_dut.u_walk.slot_block_r & u_dut.u_walk.slot_valid_r) != '0) walk_lock_waits++;
end

function automatic logic walk_in_range(input la_t la, input la_t first, input la_t last);
  if (first <= last) return la >= first && la <= last;
  return la >= first || la <= last;
endfunction

function automatic logic walk_in_scope(input la_t la, input hly_walk_cmd_t cmd);
  case (cmd.scope)
    WALK_RANGE: return walk_in_range(la, cmd.first, cmd.last);
    WALK_PART:  return line_part[la] == cmd.part;
    WALK_ALL:   return 1'b1;
    default:    return 1'b0;
  endcase
endfunction

// Bytes of memory that differ from the image, for the known bytes
function automatic logic memory_differs(input la_t la);
  line_t stored;
  stored = u_mem.peek(la);
  for (int unsigned byte_idx = 0; byte_idx < MASK_W; byte_idx++) begin
    if (image_known[la][byte_idx] && stored[8*byte_idx+:8] !== image[la][8*byte_idx+:8]) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Lines of one partition of a set list, installed dirty or clean in turn
task automatic walk_install(input la_t lines[$], input int unsigned dirty_pct);
  logic dirty;
  foreach (lines[idx]) begin
    dirty = $urandom_range(99) < dirty_pct;
    if (!dirty) send(lines[idx], OP_READ);
    else if ($urandom_range(1) == 0) send(lines[idx], OP_WRITE, '1, random_line());
    else send(lines[idx], OP_WRITE, random_mask(), random_line());
    walk_state[lines[idx]] = '{resident: 1'b1, dirty: dirty};
    walk_lines.push_back(lines[idx]);
  end
  drain();
endtask

// New sets with lines of partitions 1, 2 and 0 about half dirty, and one set
// with a dirty line in every way
task automatic walk_fill(input int unsigned sets);
  la_t         by_part       [3] [$];
  la_t         full_set      [$];
  int unsigned set;
  int unsigned writes_before;
  writes_before = u_mem.writes_total;
  for (int unsigned set_idx = 0; set_idx < sets; set_idx++) begin
    set = fresh_set();
    for (int unsigned line_idx = 0; line_idx < 2; line_idx++)
    by_part[1].push_back(fresh_line(set, 1'b0, 3'd1));
    for (int unsigned line_idx = 0; line_idx < 3; line_idx++)
    by_part[2].push_back(fresh_line(set, 1'b0, 3'd2));
    for (int unsigned line_idx = 0; line_idx < 5; line_idx++)
    by_part[0].push_back(fresh_line(set, 1'b0, 3'd0));
  end
  set = fresh_set();
  for (int unsigned way = 0; way < WAYS; way++) full_set.push_back(fresh_line(set, 1'b0, 3'd0));
  walk_install(by_part[1], 50);
  walk_install(by_part[2], 50);
  walk_install(by_part[0], 50);
  walk_install(full_set, 100);
  if (u_mem.writes_total != writes_before)
    fail($sformatf(
         "%0d write-backs while the walk sets were filled", u_mem.writes_total - writes_before));
endtask

// Start a walk and wait for o_walk_done
task automatic walk_run(input hly_walk_cmd_t cmd, input int unsigned limit, output longint took);
  longint start;
  @(posedge clk);
  walk_cmd   <= cmd;
  walk_start <= 1'b1;
  @(posedge clk);
  walk_start <= 1'b0;
  start = cycle;
  @(posedge clk);
  if (walk_done) fail("o_walk_done high in the cycle after the start");
  while (!walk_done && cycle - start < limit) @(posedge clk);
  took = cycle - start;
  if (!walk_done) fail($sformatf("%s walk not done within %0d cycles", cmd.op.name(), limit));
  if (took > walk_longest) walk_longest = took;
endtask

// One walk over the lines the testbench knows, with no other traffic. The
// expected write-backs, drops and kept count come from the line table.
task automatic walk_check(input hly_walk_cmd_t cmd);
  int unsigned write_index;
  int unsigned expect_drops[PARTS];
  int unsigned expect_kept;
  int unsigned written     [ la_t];
  int unsigned reads_before[ la_t];
  logic        expect_write[ la_t];
  logic        in_scope;
  longint      took;

  expect_kept = 0;
  foreach (expect_drops[part]) expect_drops[part] = 0;
  foreach (walk_inval_seen[part]) walk_inval_seen[part] = 0;
  foreach (walk_lines[idx]) begin
    automatic la_t la = walk_lines[idx];
    in_scope = walk_state[la].resident && walk_in_scope(la, cmd);
    expect_write[la] = in_scope && walk_state[la].dirty && cmd.op != WALK_INVAL;
    if (in_scope && cmd.op == WALK_INVAL && walk_state[la].dirty) expect_kept++;
    if (in_scope && (cmd.op == WALK_CLEAN_INV || (cmd.op == WALK_INVAL && !walk_state[la].dirty)))
      expect_drops[line_part[la]]++;
  end

  write_index = u_mem.all_writes.size();
  walk_watch  = 1'b1;
  walk_run(cmd, 20 * SETS * (WAYS + 1), took);
  wait_cycles(5);
  walk_watch = 1'b0;

  // Done only after every write-back is acknowledged
  if (u_mem.outstanding_writes() != 0)
    fail($sformatf("%0d write-backs outstanding at o_walk_done", u_mem.outstanding_writes()));
  for (int unsigned idx = write_index; idx < u_mem.all_writes.size(); idx++) begin
    automatic la_t la = u_mem.all_writes[idx].la;
    written[la] = written.exists(la) ? written[la] + 1 : 1;
    if (!expect_write.exists(la) || !expect_write[la])
      fail($sformatf("%s walk: line %h written back, not expected", cmd.op.name(), la));
  end
  foreach (expect_write[la]) begin
    if (!expect_write[la]) continue;
    if (!written.exists(la))
      fail($sformatf("%s walk: dirty line %h not written back", cmd.op.name(), la));
    else if (written[la] != 1)
      fail($sformatf("%s walk: line %h written back %0d times", cmd.op.name(), la, written[la]));
    if (memory_differs(la))
      fail($sformatf(
           "%s walk: memory of line %h differs from the image at o_walk_done", cmd.op.name(), la));
  end
  for (int unsigned part = 0; part < PARTS; part++) begin
    if (walk_inval_seen[part] != expect_drops[part]) begin
      fail($sformatf(
           "%s walk: %0d lines of partition %0d dropped, %0d expected",
           cmd.op.name(),
           walk_inval_seen[part],
           part,
           expect_drops[part]
           ));
    end
  end
  if (walk_kept != WALK_KEPT_W'(expect_kept))
    fail($sformatf("%s walk: %0d lines kept, %0d expected", cmd.op.name(), walk_kept, expect_kept));
  $display("%s: %s walk, scope %s, %0d cycles, %0d write-backs, %0d kept", test_name, cmd.op.name(),
           cmd.scope.name(), took, u_mem.all_writes.size() - write_index, walk_kept);

  // Table after the walk
  foreach (walk_lines[idx]) begin
    automatic la_t la = walk_lines[idx];
    if (!walk_state[la].resident || !walk_in_scope(la, cmd)) continue;
    case (cmd.op)
      WALK_CLEAN: walk_state[la].dirty = 1'b0;
      WALK_INVAL: if (!walk_state[la].dirty) walk_state[la].resident = 1'b0;
      default:    walk_state[la] = '{resident: 1'b0, dirty: 1'b0};
    endcase
  end

  // Held lines read without a memory read, dropped lines with one, in the
  // order of the partitions' masks so that the reads evict nothing
  foreach (walk_lines[idx]) reads_before[walk_lines[idx]] = reads_of(walk_lines[idx]);
  for (int unsigned round = 0; round < 3; round++) begin
    foreach (walk_lines[idx]) begin
      automatic la_t la = walk_lines[idx];
      if (line_part[la] == part_t'(round == 0 ? 1 : round == 1 ? 2 : 0)) send(la, OP_READ);
    end
    drain();
  end
  foreach (walk_lines[idx]) begin
    automatic la_t la = walk_lines[idx];
    if (reads_of(la) != reads_before[la] + (walk_state[la].resident ? 0 : 1)) begin
      fail($sformatf(
           "%s walk: line %h %s, read %0d times from memory afterwards",
           cmd.op.name(),
           la,
           walk_state[la].resident ? "held" : "dropped",
           reads_of(
               la
           ) - reads_before[la]
           ));
    end
    walk_state[la].resident = 1'b1;
  end
endtask

// Range bounds on lines of the table, a quarter and three quarters up
function automatic void walk_bounds(output la_t low, output la_t high);
  la_t sorted[$];
  foreach (walk_lines[idx]) sorted.push_back(walk_lines[idx]);
  sorted.sort();
  low  = sorted[sorted.size()/4];
  high = sorted[3*sorted.size()/4];
endfunction

// Every scope of one operation, each on new sets beside the lines of the
// rounds before it, then a clean of the whole cache
task automatic walk_op_rounds(input hly_walk_op_e op);
  hly_walk_cmd_t cmd;
  la_t           low;
  la_t           high;
  for (int unsigned round = 0; round < 5; round++) begin
    walk_fill(3);
    walk_bounds(low, high);
    cmd = '{op: op, scope: WALK_RANGE, part: '0, first: low, last: high};
    case (round)
      1: cmd = '{op: op, scope: WALK_RANGE, part: '0, first: high, last: low};
      2: cmd.scope = WALK_PART;
      3: cmd = '{op: op, scope: WALK_PART, part: 3'd2, first: '0, last: '0};
      4: cmd.scope = WALK_ALL;
      default: ;
    endcase
    walk_check(cmd);
  end
  walk_check('{op: WALK_CLEAN, scope: WALK_ALL, part: '0, first: '0, last: '0});
  sweep();
endtask

task automatic test_walk_clean();
  walk_op_rounds(WALK_CLEAN);
endtask

task automatic test_walk_inval();
  walk_op_rounds(WALK_INVAL);
endtask

task automatic test_walk_clean_inv();
  walk_op_rounds(WALK_CLEAN_INV);
endtask

// Every way of many sets dirty, in partitions 0 and 2, walked by each
// operation in turn
task automatic test_walk_dirty_sets();
  la_t         lines[$];
  int unsigned set;
  for (int unsigned set_idx = 0; set_idx < 8; set_idx++) begin
    set = fresh_set();
    lines.delete();
    for (int unsigned way = 0; way < WAYS; way++)
    lines.push_back(fresh_line(set, 1'b0, way < 12 ? 3'd2 : 3'd0));
    walk_install(lines[0:11], 100);
    walk_install(lines[12:15], 100);
  end
  walk_check('{op: WALK_INVAL, scope: WALK_ALL, part: '0, first: '0, last: '0});
  walk_check('{op: WALK_CLEAN, scope: WALK_PART, part: 3'd2, first: '0, last: '0});
  walk_check('{op: WALK_CLEAN_INV, scope: WALK_ALL, part: '0, first: '0, last: '0});
  sweep();
endtask

// Walks beside random traffic. Lines that no request touches from the start
// of the walk must be in memory at o_walk_done after a clean, and must be
// read from memory afterwards after a clean-invalidate.
task automatic test_walk_traffic();
  hly_walk_cmd_t cmd;
  logic          busy_at_start[la_t];
  int unsigned   reads_before [la_t];
  int unsigned   checked;
  la_t           pool         [   $];
  longint        took;
  la_t           low;
  la_t           high;
  make_pools(16, 12, 3);
  foreach (host_lines[idx]) pool.push_back(host_lines[idx]);
  foreach (stash_lines[idx]) pool.push_back(stash_lines[idx]);
  pool.sort();
  low  = pool[pool.size()/3];
  high = pool[2*pool.size()/3];
  random_traffic(1500);
  for (int unsigned round = 0; round < 9; round++) begin
    cmd = '{
        op: hly_walk_op_e'(1 + round % 3),
        scope: hly_walk_scope_e'((round / 3) % 3),
        part: 3'd1,
        first: low,
        last: high
    };
    walk_touched.delete();
    busy_at_start.delete();
    checked = 0;
    fork
      random_traffic(1200);
      begin
        wait_cycles($urandom_range(300));
        foreach (pool[idx]) busy_at_start[pool[idx]] = line_busy(pool[idx]);
        walk_watch = 1'b1;
        walk_run(cmd, 40 * SETS * (WAYS + 1), took);
        if (cmd.op != WALK_INVAL) begin
          foreach (pool[idx]) begin
            automatic la_t la = pool[idx];
            if (busy_at_start[la] || walk_touched.exists(la) || !walk_in_scope(la, cmd)) continue;
            checked++;
            if (memory_differs(la))
              fail($sformatf(
                   "%s walk: untouched line %h not in memory at o_walk_done", cmd.op.name(), la));
          end
        end
      end
    join
    drain();
    walk_watch = 1'b0;
    $display("%s: %s walk, scope %s, %0d cycles beside traffic, %0d untouched lines checked",
             test_name, cmd.op.name(), cmd.scope.name(), took, checked);
    if (cmd.op == WALK_CLEAN_INV) begin
      foreach (pool[idx]) reads_before[pool[idx]] = reads_of(pool[idx]);
      foreach (pool[idx]) begin
        automatic la_t la = pool[idx];
        if (!busy_at_start[la] && !walk_touched.exists(la) && walk_in_scope(la, cmd))
          send(la, OP_READ);
      end
      drain();
      foreach (pool[idx]) begin
        automatic la_t la = pool[idx];
        if (!busy_at_start[la] && !walk_touched.exists(
                la
            ) && walk_in_scope(
                la, cmd
            ) && reads_of(
                la
            ) == reads_before[la])
          fail($sformatf("%s walk: untouched line %h still held afterwards", cmd.op.name(), la));
      end
    end
  end
  sweep();
  $display("%s: %0d cycles of walk sets waiting for locked ways", test_name, walk_lock_waits);
  if (walk_lock_waits == 0) fail("no walk met a way locked for replays");
endtask

// Reset in the middle of a walk, and a walk started in the first cycle
// after reset, before the slice has initialized its state
task automatic test_walk_reset();
  longint took;
  la_t    dropped[$];
  walk_fill(4);
  fork
    walk_run('{op: WALK_CLEAN_INV, scope: WALK_ALL, part: '0, first: '0, last: '0}, 100000,
             took);
    begin
      wait_cycles(40 + $urandom_range(40));
      @(posedge clk);
      rst_n <= 1'b0;
    end
  join_any
  disable fork;
  walk_start <= 1'b0;
  wait_cycles(4);
  if (!walk_done) fail("o_walk_done low during reset");

  // The cache comes out of reset empty, so memory is the reference
  host_q.delete();
  stash_q.delete();
  pending.delete();
  foreach (tag_busy[src, tag]) tag_busy[src][tag] = 1'b0;
  foreach (image[la]) begin
    image[la]       = u_mem.peek(la);
    image_known[la] = '1;
  end
  foreach (walk_lines[idx]) walk_state[walk_lines[idx]] = '{resident: 1'b0, dirty: 1'b0};

  @(posedge clk);
  rst_n      <= 1'b1;
  walk_cmd   <= '{op: WALK_CLEAN, scope: WALK_ALL, part: '0, first: '0, last: '0};
  walk_start <= 1'b1;
  @(posedge clk);
  walk_start <= 1'b0;
  @(posedge clk);
  if (walk_done) fail("o_walk_done high after a start in the first cycle after reset");
  if (init_done) fail("slice initialized in the first cycles after reset");
  took = 0;
  while (!walk_done && took < 20 * SETS * (WAYS + 1)) begin
    @(posedge clk);
    took++;
  end
  if (!walk_done) fail("walk started after reset not done");
  if (!init_done) fail("walk done before the slice initialized");
  if (u_mem.writes_total != 0)
    fail($sformatf("%0d write-backs from an empty cache", u_mem.writes_total));
  $display("%s: walk started in the first cycle after reset done after %0d cycles", test_name,
           took);

  // Fill again and walk the new lines
  walk_lines.delete();
  walk_fill(4);
  walk_check('{op: WALK_CLEAN_INV, scope: WALK_ALL, part: '0, first: '0, last: '0});
  sweep();
endtask

// Data errors met by a clean: single flips are corrected and written back,
// double flips lose the line's dirty bytes and leave it poisoned. A
// clean-invalidate afterwards drops every line, the poisoned ones included,
// and writes nothing back.
task automatic test_walk_ecc();
  la_t           lines       [   $];
  int unsigned   set;
  int unsigned   write_index;
  int unsigned   written     [la_t];
  int unsigned   reads_before[la_t];
  longint        took;
  hly_walk_cmd_t cmd;
  allow_any_err_log = 1'b1;
  set = fresh_set();
  for (int unsigned way = 0; way < 6; way++) begin
    lines.push_back(fresh_line(set, 1'b0, 3'd0));
    send(lines[way], OP_WRITE, '1, random_line());
  end
  drain();

  // Full-line write misses install in issue order, in the lowest free ways
  u_dut.inject_data_flip(set, 0, 5);
  u_dut.inject_data_flip(set, 1, 64 * 3 + 7);
  u_dut.inject_data_flip(set, 2, 10);
  u_dut.inject_data_flip(set, 2, 11);
  u_dut.inject_data_flip(set, 3, 64 * 7 + 1);
  u_dut.inject_data_flip(set, 3, 64 * 7 + 40);

  cmd = '{op: WALK_CLEAN, scope: WALK_ALL, part: '0, first: '0, last: '0};
  write_index = u_mem.all_writes.size();
  err_log.delete();
  walk_run(cmd, 20 * SETS * (WAYS + 1), took);
  for (int unsigned idx = write_index; idx < u_mem.all_writes.size(); idx++) begin
    automatic la_t la = u_mem.all_writes[idx].la;
    written[la] = written.exists(la) ? written[la] + 1 : 1;
  end
  foreach (lines[way]) begin
    automatic la_t  la = lines[way];
    automatic logic bad = (way == 2 || way == 3);
    if (bad && written.exists(la))
      fail($sformatf("line %h with an uncorrectable word written back", la));
    if (!bad && (!written.exists(la) || written[la] != 1))
      fail($sformatf("line %h written back %0d times", la, written.exists(la) ? written[la] : 0));
    if (!bad && memory_differs(la))
      fail($sformatf("line %h: memory differs from the image after the clean", la));
    if (way < 2 && !logged(ERR_ECC_CORR, la))
      fail($sformatf("line %h: corrected word not logged", la));
    if (bad && !logged(ERR_ECC_UNCORR, la))
      fail($sformatf("line %h: uncorrectable word not logged", la));
  end
  foreach (err_log[idx]) begin
    if (!(err_log[idx].cause inside {ERR_ECC_CORR, ERR_ECC_UNCORR}))
      fail($sformatf("unexpected error %s at %h", err_log[idx].cause.name(), err_log[idx].addr));
  end

  // The poisoned lines answer SLVERR, the others are held and read right,
  // the corrected ones without a second correction
  wait_cycles(20);
  err_log.delete();
  foreach (lines[way]) reads_before[lines[way]] = reads_of(lines[way]);
  foreach (lines[way]) begin
    if (way == 2 || way == 3) begin
      image_known[lines[way]] = '0;
      send(lines[way], OP_READ, '1, '0, EXPECT_SLVERR, 1'b0);
    end else begin
      send(lines[way], OP_READ);
    end
  end
  drain();
  foreach (lines[way]) begin
    if (reads_of(lines[way]) != reads_before[lines[way]])
      fail($sformatf("line %h read from memory after the clean", lines[way]));
  end
  if (logged(ERR_ECC_CORR, lines[0]) || logged(ERR_ECC_CORR, lines[1]))
    fail("corrected line not written back in place by the clean");

  // Clean-invalidate: nothing is dirty, every line goes
  write_index = u_mem.all_writes.size();
  walk_run('{op: WALK_CLEAN_INV, scope: WALK_ALL, part: '0, first: '0, last: '0},
           20 * SETS * (WAYS + 1), took);
  if (u_mem.all_writes.size() != write_index)
    fail($sformatf(
         "%0d write-backs by a clean-invalidate of clean lines",
         u_mem.all_writes.size() - write_index
         ));
  foreach (lines[way]) begin
    image[lines[way]] = u_mem.peek(lines[way]);
    image_known[lines[way]] = '1;
    reads_before[lines[way]] = reads_of(lines[way]);
    send(lines[way], OP_READ);
  end
  drain();
  foreach (lines[way]) begin
    if (reads_of(lines[way]) != reads_before[lines[way]] + 1)
      fail($sformatf("line %h held after the clean-invalidate", lines[way]));
  end
endtask

// A clean over one dirty line while the host keeps writing that line. The
// walker takes the line into its mask at the first visit and writes it back
// once, so later writes leave it dirty in the cache. The writes stop after
// 1,500 cycles, so that a walker that keeps revisiting the set still ends.
task automatic test_walk_redirty();
  la_t         la;
  int unsigned prior;
  int unsigned written;
  logic        writing;
  longint      start;
  longint      took;
  host_valid_pct = 100;
  for (int unsigned round = 0; round < 4; round++) begin
    la = fresh_line(fresh_set(), 1'b0, 3'd0);
    send(la, OP_WRITE, '1, random_line());
    drain();
    prior   = u_mem.writes_of.exists(la) ? u_mem.writes_of[la] : 0;
    writing = 1'b1;
    start   = cycle;
    fork
      while (writing && cycle - start < 1500) begin
        send(la, OP_WRITE, random_mask(), random_line());
        wait_cycles(2 + round);
      end
      begin
        walk_run('{op: WALK_CLEAN, scope: WALK_RANGE, part: '0, first: la, last: la},
                 40 * SETS * (WAYS + 1), took);
        writing = 1'b0;
      end
    join
    drain();
    written = (u_mem.writes_of.exists(la) ? u_mem.writes_of[la] : 0) - prior;
    $display("%s: round %0d, walk of %0d cycles, %0d write-backs of the line", test_name, round,
             took, written);
    if (written != 1) fail($sformatf("line %h written back %0d times by one clean", la, written));
  end
endtask

// Every way of every set dirty, cleaned with no other traffic. The bound is
// the specification's 50,000 cycles for 512 sets, scaled to this build.
task automatic test_walk_speed();
  longint      took;
  la_t         lines [$];
  int unsigned bound;
  u_mem.wr_ready_pct = 100;
  u_mem.wr_delay_min = 20;
  u_mem.wr_delay_max = 60;
  host_valid_pct = 100;
  for (int unsigned set = 0; set < SETS; set++) begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      automatic la_t la = line_at(set, LTAG_W'(way * 977 + set + 1));
      add_line(la, 1'b0, 3'd0, 1'b0);
      send(la, OP_WRITE, '1, random_line());
      walk_state[la] = '{resident: 1'b1, dirty: 1'b1};
      walk_lines.push_back(la);
    end
  end
  drain();
  bound = 50000 * SETS / 512;
  walk_check('{op: WALK_CLEAN, scope: WALK_ALL, part: '0, first: '0, last: '0});
  $display("%s: %0d dirty lines cleaned in %0d cycles, %0.2f cycles a line, bound %0d", test_name,
           SETS * WAYS, walk_longest, real'(walk_longest) / real'(SETS * WAYS), bound);
  if (walk_longest > bound)
    fail($sformatf("clean of a dirty slice took %0d cycles, bound %0d", walk_longest, bound));
endtask

// ============================================================================
// Correction bursts, errors beside write-backs, locked partitions, write-back rate
// ============================================================================

// Single-bit errors in two ways of each of many sets, read back to back so
// that corrections are pushed in consecutive cycles. Every error is
// reported, and a second read finds none left. A tag or state error is
// found by any read of its set, a data error by a read of its line.
function automatic logic logged_in_set(input la_t la);
  foreach (err_log[idx]) begin
    if (err_log[idx].cause == ERR_ECC_CORR &&
        set_of_line(err_log[idx].addr[PA_W-1:LINE_OFF_W]) == set_of_line(la))
      return 1'b1;
  end
  return 1'b0;
endfunction

// Cycles in which a request waits at issue for a correction entry
int unsigned fix_full_waits = 0;

always @(posedge clk) begin
  if (rst_n && host_valid && !u_dut.u_issue.fix_room) fix_full_waits++;
end

task automatic test_fix_storm();
  la_t         lines     [$];
  logic        data_flip [$];
  int unsigned set;
  int unsigned kind;
  allow_ecc_corr = 1'b1;
  host_valid_pct = 100;
  rsp_ready_pct  = 100;
  for (int unsigned round = 0; round < 4; round++) begin
    lines.delete();
    data_flip.delete();
    for (int unsigned index = 0; index < 10; index++) begin
      set = fresh_set();
      lines.push_back(fresh_line(set));
      lines.push_back(fresh_line(set));
    end
    foreach (lines[index]) send(lines[index], OP_WRITE, '1, random_line());
    drain();

    // Full-line writes to an empty set install in ways 0 and 1, in order.
    // Way 0 takes a data, tag or state error, way 1 a data or tag error.
    foreach (lines[index]) begin
      set  = set_of_line(lines[index]);
      kind = index % 2 == 0 ? (index / 2 + round) % 3 : (index / 2 + round) % 2;
      data_flip.push_back(kind == 0);
      case (kind)
        0: u_dut.inject_data_flip(set, index % 2, $urandom_range(575));
        1: u_dut.inject_tag_flip(set, index % 2, $urandom_range(LTAG_W + PART_W - 1));
        default: u_dut.inject_state_flip(set, $urandom_range(WAYS * 5 - 1));
      endcase
    end
    err_log.delete();
    for (int unsigned way = 0; way < 2; way++) begin
      foreach (lines[index]) begin
        if (index % 2 == way) send(lines[index], OP_READ);
      end
    end
    drain();
    foreach (lines[index]) begin
      if (data_flip[index] ? !logged(ERR_ECC_CORR, lines[index]) : !logged_in_set(lines[index]))
        fail($sformatf("round %0d: corrected error of line %h not logged", round, lines[index]));
    end

    // Nothing is left to correct
    err_log.delete();
    allow_ecc_corr = 1'b0;
    foreach (lines[index]) send(lines[index], OP_READ);
    drain();
    allow_ecc_corr = 1'b1;
  end
  $display("%s: %0d cycles with a request waiting for a correction entry", test_name,
           fix_full_waits);
  if (fix_full_waits == 0) fail("the correction queue never filled");
endtask

// A partial write hit meets an uncorrectable word while the line's older
// write-back is still in flight. The line stays poisoned, and the write's
// bytes leave over the older entry's bytes.
task automatic test_wr_uncorr_flight();
  la_t         line_a;
  la_t         line_b;
  int unsigned set;
  line_t       first;
  line_t       data;
  line_t       expect_line;
  mask_t       mask;
  allow_any_err_log  = 1'b1;
  host_valid_pct     = 100;
  u_mem.wr_ready_pct = 100;
  for (int unsigned round = 0; round < 6; round++) begin
    set    = fresh_set();
    line_a = fresh_line(set, 1'b0, 3'd3);
    line_b = fresh_line(set, 1'b0, 3'd3);
    first  = random_line();
    send(line_a, OP_WRITE, '1, first);
    drain();

    // B evicts dirty A, whose write-back stays in flight
    u_mem.hold_acks = 1'b1;
    send(line_b, OP_WRITE, '1, random_line());
    while (!u_mem.writes_of.exists(line_a)) @(posedge clk);
    send(line_a, OP_WRITE, random_mask(), random_line());
    wait_answered(line_a);

    // Uncorrectable word under the next partial write hit, once the line's
    // late data write is done
    wait_cycles(10);
    u_dut.inject_data_flip(set, 0, 64 * (round % 8) + 3);
    u_dut.inject_data_flip(set, 0, 64 * (round % 8) + 40);
    err_log.delete();
    mask = random_mask();
    data = random_line();
    send(line_a, OP_WRITE, mask, data, EXPECT_OKAY, 1'b0);
    wait_answered(line_a);
    expect_line = (first & ~hly_slice_pipe_pkg::bit_mask(mask)) |
        (data & hly_slice_pipe_pkg::bit_mask(mask));
    image[line_a] = expect_line;
    image_known[line_a] = '1;
    if (!logged(ERR_ECC_UNCORR, line_a))
      fail($sformatf("line %h: uncorrectable word not logged", line_a));
    send(line_a, OP_READ, '1, '0, EXPECT_SLVERR, 1'b0);
    wait_answered(line_a);

    // Once evicted, the line reads the buffered bytes
    send(line_b, OP_WRITE, '1, random_line());
    wait_answered(line_b);
    send(line_a, OP_READ, '1, '0, EXPECT_OKAY, 1'b0);
    wait_answered(line_a);
    u_mem.hold_acks = 1'b0;
    drain();
    if (u_mem.peek(line_a) !== expect_line)
      fail($sformatf("line %h: memory differs from the older write-back under the write", line_a));
    send(line_a, OP_READ);
    drain();
  end
endtask

// A fill of the one-way partition 3 while line A's replays lock its way
// installs nothing. Its reads are answered from the fill, and a later read
// goes to memory again.
int unsigned locked_fills = 0;

always @(posedge clk) begin
  if (rst_n && u_dut.u_pipe.u_decide.i_op_valid &&
      u_dut.u_pipe.u_decide.i_op_kind == hly_slice_pipe_pkg::KIND_FILL &&
      u_dut.u_pipe.u_decide.i_mshr_install[u_dut.u_pipe.u_decide.i_op_mshr] &&
      u_dut.u_pipe.u_decide.part_mask != '0 && !u_dut.u_pipe.u_decide.victim_found)
    locked_fills++;
end

task automatic test_fill_locked();
  la_t         line_a;
  la_t         line_b;
  int unsigned set;
  int unsigned fills_first;
  int unsigned reads_b;
  logic        with_write;
  host_valid_pct     = 100;
  u_mem.rd_delay_min = 150;
  u_mem.rd_delay_max = 150;
  u_mem.rd_ready_pct = 100;
  for (int unsigned round = 0; round < 8; round++) begin
    set         = fresh_set();
    line_a      = fresh_line(set, 1'b0, 3'd3);
    line_b      = fresh_line(set, 1'b0, 3'd3);
    with_write  = round % 2 == 1;
    fills_first = locked_fills;

    // Requests of one set issue eight cycles apart, so B's read goes second
    send(line_a, OP_READ);
    send(line_b, OP_READ);
    send(line_a, OP_WRITE, random_mask(), random_line());
    send(line_a, OP_READ);
    send(line_a, OP_WRITE, random_mask(), random_line());
    send(line_b, OP_READ);
    if (with_write) send(line_b, OP_WRITE, random_mask(), random_line());
    send(line_b, OP_READ);
    send(line_a, OP_READ);
    drain();
    if (locked_fills == fills_first)
      fail($sformatf("round %0d: no fill of line %h met a locked partition", round, line_b));
    reads_b = reads_of(line_b);
    if (reads_b != (with_write ? 2 : 1))
      fail($sformatf("round %0d: line %h read %0d times from memory", round, line_b, reads_b));

    // Not installed without the write
    send(line_b, OP_READ);
    drain();
    if (!with_write && reads_of(line_b) != reads_b + 1)
      fail($sformatf("round %0d: line %h installed by a fill with every way locked", round, line_b));
  end
  $display("%s: %0d fills met a locked partition", test_name, locked_fills);
endtask

// Stash-like full-line writes to a ring region, each evicting a dirty line.
// At the target-1 load of one line every eight cycles the slice takes every
// write at once. At full speed the sender's one line every two cycles and
// the data port's turns leave about 2.3 cycles a line, where a sender of one
// line every four cycles needs four.
task automatic test_wb_rate();
  la_t         ring  [$];
  longint      start;
  longint      took;
  int unsigned stalls;
  int unsigned writes_before;
  u_mem.wr_ready_pct = 100;
  u_mem.wr_delay_min = 10;
  u_mem.wr_delay_max = 20;
  host_valid_pct     = 100;
  stash_valid_pct    = 100;
  rsp_ready_pct      = 100;
  for (int unsigned set = 0; set < SETS; set++) begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      send(line_at(set, LTAG_W'(way * 977 + set + 1)), OP_WRITE, '1, random_line());
    end
  end
  drain();
  for (int unsigned index = 0; index < 4 * SETS * WAYS; index++) begin
    automatic la_t la = line_at(index % SETS, LTAG_W'(24'h40_0000 + index / SETS));
    add_line(la, 1'b1, 3'd0, 1'b0);
    ring.push_back(la);
  end

  // Target-1 load
  stalls = 0;
  start  = cycle;
  for (int unsigned index = 0; index < 2 * SETS * WAYS; index++) begin
    send(ring[index], OP_WRITE, '1, random_line());
    repeat (8) begin
      @(posedge clk);
      if (stash_valid && !stash_ready) stalls++;
    end
  end
  took = cycle - start;
  drain();
  $display("%s: %0d lines at one per 8 cycles, %0d cycles, %0d stalled cycles", test_name,
           2 * SETS * WAYS, took, stalls);
  if (stalls > 2 * SETS * WAYS / 16)
    fail($sformatf("%0d stalled cycles at one line per 8 cycles", stalls));

  // Full speed
  writes_before = u_mem.writes_total;
  start = cycle;
  for (int unsigned index = 2 * SETS * WAYS; index < 4 * SETS * WAYS; index++) begin
    send(ring[index], OP_WRITE, '1, random_line());
  end
  while (stash_q.size() != 0 || stash_valid) @(posedge clk);
  took = cycle - start;
  drain();
  $display("%s: %0d lines at full speed in %0d cycles, %0d write-backs", test_name,
           2 * SETS * WAYS, took, u_mem.writes_total - writes_before);
  if (took > 2 * SETS * WAYS * 3)
    fail($sformatf("%0d lines took %0d cycles, at most 3 a line expected", 2 * SETS * WAYS, took));
endtask

// A partial write that meets an uncorrectable word poisons its line, and a
// poisoned line is never dirty, so a tag error that drops it logs nothing
task automatic test_poison_tag_lost();
  la_t         la;
  int unsigned set;
  mask_t       mask;
  allow_any_err_log = 1'b1;
  host_valid_pct    = 100;
  for (int unsigned round = 0; round < 6; round++) begin
    set = fresh_set();
    la  = fresh_line(set);
    send(la, OP_READ);
    drain();

    flip_word_all_ways(set, round % 8, 3);
    flip_word_all_ways(set, round % 8, 40);
    err_log.delete();
    mask = random_mask();
    mask[0] = 1'b0;
    send(la, OP_WRITE, mask, random_line(), EXPECT_OKAY, 1'b0);
    drain();
    if (!logged(ERR_ECC_UNCORR, la))
      fail($sformatf("line %h: uncorrectable word not logged", la));

    // Two flips in every tag entry of the set
    for (int unsigned way = 0; way < WAYS; way++) begin
      u_dut.inject_tag_flip(set, way, (round + way) % (LTAG_W + PART_W));
      u_dut.inject_tag_flip(set, way, (round + way + 7) % (LTAG_W + PART_W));
    end
    send(la, OP_READ, '1, '0, EXPECT_OKAY, 1'b0);
    drain();
    if (logged(ERR_TAG_UNCORR, la))
      fail($sformatf("line %h: poisoned line logged as a lost dirty line", la));
  end
endtask

// ============================================================================
// Classes and the issue order of fills and replays
// ============================================================================

la_t  rd_order    [$];
logic rd_order_on = 1'b0;

always @(posedge clk) begin
  if (rst_n && rd_order_on && mem_rd_valid && mem_rd_ready) rd_order.push_back(mem_rd.la);
end

// Misses wait to send while memory refuses reads. The read already in the
// output register goes first, and the isochronous miss must follow it
// whatever its place in the round-robin order.
task automatic test_iso_send();
  la_t         lines    [$];
  la_t         iso_line;
  la_t         held;
  int unsigned iso_slot;
  int unsigned set;
  logic        done;

  // Ageing is pushed past the test's waits, so only the class orders the reads
  cfg.age_limit <= 8'd255;
  for (int unsigned round = 0; round < 4; round++) begin
    iso_slot = round == 0 ? 6 : round == 1 ? 3 : round == 2 ? 1 : 5;
    u_mem.rd_ready_pct = 0;
    wait_cycles(2);
    lines.delete();
    for (int unsigned slot = 0; slot < 7; slot++) begin
      set = fresh_set();
      if (slot == iso_slot) begin
        iso_line = line_at(set, LTAG_W'({$urandom, $urandom}));
        add_line(iso_line, 1'b0, 3'd2, 1'b1);
        lines.push_back(iso_line);
      end else begin
        lines.push_back(fresh_line(set));
      end
    end
    foreach (lines[slot]) send(lines[slot], OP_READ);
    while (host_q.size() != 0 || host_valid) @(posedge clk);
    wait_cycles(16);
    if (!mem_rd_valid) begin
      fail($sformatf("round %0d: no read waiting at the port", round));
      held = '0;
    end else begin
      held = mem_rd.la;
    end

    rd_order.delete();
    rd_order_on        = 1'b1;
    u_mem.rd_ready_pct = 100;
    done               = 1'b0;
    for (int unsigned count = 0; count < 200 && !done; count++) begin
      @(posedge clk);
      done = rd_order.size() >= lines.size();
    end
    rd_order_on = 1'b0;
    if (!done) begin
      fail($sformatf("round %0d: %0d of %0d reads sent", round, rd_order.size(), lines.size()));
    end else if (rd_order[0] != held) begin
      fail($sformatf("round %0d: line %h sent before the waiting read %h", round, rd_order[0],
                     held));
    end else if (held != iso_line && rd_order[1] != iso_line) begin
      fail($sformatf("round %0d: line %h sent ahead of isochronous line %h", round, rd_order[1],
                     iso_line));
    end
    u_mem.rd_ready_pct = 80;
    drain();
  end
  cfg.age_limit <= 8'd64;
  sweep();
endtask

la_t  wr_order    [$];
logic wr_order_on = 1'b0;

always @(posedge clk) begin
  if (rst_n && wr_order_on && mem_wr_valid && mem_wr_ready) wr_order.push_back(mem_wr.la);
end

// Bypass writes wait in the write-back buffer while memory refuses writes.
// The sender's output queue holds two of them already, and the isochronous
// write must be the next one sent.
task automatic test_iso_writeback();
  la_t         lines    [$];
  la_t         iso_line;
  int unsigned iso_slot;
  int unsigned set;
  int unsigned place;
  logic        done;
  cfg.age_limit <= 8'd255;
  for (int unsigned round = 0; round < 4; round++) begin
    iso_slot = round == 0 ? 6 : round == 1 ? 4 : round == 2 ? 3 : 5;
    u_mem.wr_ready_pct = 0;
    wait_cycles(2);
    lines.delete();
    for (int unsigned slot = 0; slot < 7; slot++) begin
      set = fresh_set();
      if (slot == iso_slot) begin
        iso_line = line_at(set, LTAG_W'({$urandom, $urandom}));
        add_line(iso_line, 1'b0, 3'd2, 1'b1);
        lines.push_back(iso_line);
      end else begin
        lines.push_back(fresh_line(set));
      end
    end
    foreach (lines[slot]) send(lines[slot], OP_BYP_WRITE, random_mask(), random_line());
    while (host_q.size() != 0 || host_valid || pending.size() != 0) @(posedge clk);
    wait_cycles(16);

    wr_order.delete();
    wr_order_on        = 1'b1;
    u_mem.wr_ready_pct = 100;
    done               = 1'b0;
    for (int unsigned count = 0; count < 200 && !done; count++) begin
      @(posedge clk);
      done = wr_order.size() >= lines.size();
    end
    wr_order_on = 1'b0;
    place = lines.size();
    foreach (wr_order[idx]) if (wr_order[idx] == iso_line && idx < place) place = idx;
    if (!done) begin
      fail($sformatf("round %0d: %0d of %0d write-backs sent", round, wr_order.size(),
                     lines.size()));
    end else if (place > 2) begin
      fail($sformatf("round %0d: isochronous write-back of %h sent in place %0d", round,
                     iso_line, place));
    end
    u_mem.wr_ready_pct = 80;
    drain();
  end
  cfg.age_limit <= 8'd64;
  sweep();
endtask

// A fill or replay is ready while its MSHR holds the fill or a parked
// request and none of its ops is in flight. Its wait is counted from then
// to its issue, and the parts of it that a host request or visit, or a stash
// op, spends in the interlock stages of its set, having issued after the
// wait began, are counted apart. Host requests and visits wait while a fill
// or replay is on offer, so without corrections their part is zero. A stash
// op that has waited STASH_WAIT cycles may pass the fill or replay on offer
// and take its set, so the stash part and the passes are only reported.
localparam int unsigned MS_FILLED = 2;
localparam int unsigned MS_REPLAY = 3;

int unsigned offer_wait       [MSHRS];
longint      offer_start      [MSHRS];
int unsigned offer_behind     [MSHRS];
int unsigned offer_stash      [MSHRS];
int unsigned offer_passed     [MSHRS];
longint      low_issue        [SETS];
longint      stash_issue      [SETS];
int unsigned offer_wait_max   = 0;
int unsigned offer_behind_max = 0;
int unsigned offer_stash_max  = 0;
int unsigned offer_passed_max = 0;
int unsigned offer_taken      = 0;
logic        offer_watch      = 1'b0;

function automatic logic in_interlock(longint issued, longint start);
  return issued >= start && cycle > issued && cycle - issued < hly_slice_pipe_pkg::ST_LAST;
endfunction

always @(posedge clk) begin
  logic        ready;
  logic        taken;
  logic        offered;
  int unsigned set;
  for (int unsigned idx = 0; idx < MSHRS; idx++) begin
    ready = u_dut.u_mshr.valid_r[idx] && !u_dut.mshr_busy[idx] &&
        (int'(u_dut.u_mshr.state_r[idx]) == MS_FILLED ||
         (int'(u_dut.u_mshr.state_r[idx]) == MS_REPLAY && u_dut.u_mshr.listed_r[idx]));
    taken = (u_dut.fill_take && u_dut.fill_id == MSHR_W'(idx)) ||
        (u_dut.replay_take && u_dut.replay_id == MSHR_W'(idx));
    offered = u_dut.fill_cand ? u_dut.fill_id == MSHR_W'(idx) :
        u_dut.replay_cand && u_dut.replay_id == MSHR_W'(idx);
    set = set_of_line(u_dut.mshr_la[idx]);
    if (!rst_n || !ready) begin
      offer_wait[idx]   = 0;
      offer_behind[idx] = 0;
      offer_stash[idx]  = 0;
      offer_passed[idx] = 0;
      continue;
    end
    if (offer_wait[idx] == 0) offer_start[idx] = cycle;
    if (in_interlock(low_issue[set], offer_start[idx])) offer_behind[idx]++;
    if (in_interlock(stash_issue[set], offer_start[idx])) offer_stash[idx]++;
    if (offered && u_dut.stash_take != '0) offer_passed[idx]++;
    if (taken) begin
      if (offer_watch) begin
        offer_taken++;
        if (offer_wait[idx] > offer_wait_max) offer_wait_max = offer_wait[idx];
        if (offer_behind[idx] > offer_behind_max) offer_behind_max = offer_behind[idx];
        if (offer_stash[idx] > offer_stash_max) offer_stash_max = offer_stash[idx];
        if (offer_passed[idx] > offer_passed_max) offer_passed_max = offer_passed[idx];
      end
      offer_wait[idx]   = 0;
      offer_behind[idx] = 0;
      offer_stash[idx]  = 0;
      offer_passed[idx] = 0;
    end else begin
      offer_wait[idx]++;
    end
  end

  // Host requests and visits, and stash ops, issued by set
  if (!rst_n) begin
    foreach (low_issue[idx]) low_issue[idx] = -1;
    foreach (stash_issue[idx]) stash_issue[idx] = -1;
  end else if (u_dut.host_take || u_dut.scrub_take || u_dut.walk_take) begin
    low_issue[set_of_line(u_dut.issue_op.la)] = cycle;
  end else if (u_dut.stash_take) begin
    stash_issue[set_of_line(u_dut.issue_op.la)] = cycle;
  end
end

// A storm of host and stash requests over two sets keeps both sets busy,
// while fills are held back and let go in bursts so that many MSHRs turn
// ready together
task automatic test_offer_wait();
  logic storm_done;
  host_valid_pct     = 100;
  stash_valid_pct    = 100;
  rsp_ready_pct      = 100;
  u_mem.rd_ready_pct = 100;
  u_mem.wr_ready_pct = 100;
  u_mem.rd_delay_min = 4;
  u_mem.rd_delay_max = 40;
  u_mem.wr_delay_min = 4;
  u_mem.wr_delay_max = 20;
  make_pools(2, 30, 4);
  offer_watch = 1'b1;
  storm_done = 1'b0;
  fork
    begin
      random_traffic(6000, 20, 0);
      storm_done = 1'b1;
    end
    while (!storm_done) begin
      u_mem.hold_fills = 1'b1;
      wait_cycles(50);
      u_mem.hold_fills = 1'b0;
      wait_cycles(50);
    end
  join
  u_mem.hold_fills = 1'b0;
  drain();
  offer_watch = 1'b0;
  $display({"%s: %0d fills and replays, longest wait %0d cycles, longest behind host requests ",
            "and visits %0d, longest behind stash ops %0d, most passes of one wait %0d"},
           test_name, offer_taken, offer_wait_max, offer_behind_max, offer_stash_max,
           offer_passed_max);
  if (offer_taken < 1000) fail($sformatf("only %0d fills and replays", offer_taken));
  if (offer_behind_max > 0)
    fail($sformatf("a fill or replay waited %0d cycles behind a host request or visit",
                   offer_behind_max));
  sweep();
endtask

// ============================================================================
// Read holds, the lowest group and the MSHR cap
// ============================================================================

// Lines of one partition, each in a set of its own
function automatic void fresh_lines(output la_t lines[$], input int unsigned count,
                                    input part_t part, input logic iso = 1'b0);
  la_t la;
  lines.delete();
  for (int unsigned index = 0; index < count; index++) begin
    la = line_at(fresh_set(), LTAG_W'({$urandom, $urandom}));
    add_line(la, 1'b0, part, iso);
    lines.push_back(la);
  end
endfunction

// No memory read of any of the lines for a number of cycles
task automatic expect_no_read(input la_t lines[$], input int unsigned count, input string what);
  repeat (count) begin
    @(posedge clk);
    if (mem_rd_valid && mem_rd_ready) begin
      foreach (lines[idx]) begin
        if (mem_rd.la == lines[idx]) fail($sformatf("%s: line %h read while held", what, lines[idx]));
      end
    end
  end
endtask

task automatic wait_read(input la_t la, input int unsigned limit, input string what);
  for (int unsigned count = 0; count < limit && reads_of(la) == 0; count++) @(posedge clk);
  if (reads_of(la) == 0) fail($sformatf("%s: line %h not read in %0d cycles", what, la, limit));
endtask

// Misses of a held partition stay in their MSHRs, the isochronous one too,
// while another partition's misses are served
task automatic test_rd_hold();
  la_t held [$];
  la_t other[$];
  la_t iso  [$];
  logic done;
  fresh_lines(held, 3, 3'd1);
  fresh_lines(iso, 1, 3'd1, 1'b1);
  fresh_lines(other, 3, 3'd0);
  held.push_back(iso[0]);
  bw_vec.rd_hold[1] <= 1'b1;
  foreach (held[idx]) send(held[idx], OP_READ);
  foreach (other[idx]) send(other[idx], OP_READ);
  fork
    expect_no_read(held, 400, "rd_hold");
    foreach (other[idx]) begin
      wait_answered_within(other[idx], 400, done);
      if (!done) fail($sformatf("line %h of a free partition not answered", other[idx]));
    end
  join
  if (at_cap != 8'b0000_0010) fail($sformatf("at-cap bits %b with 4 held misses", at_cap));

  bw_vec.rd_hold[1] <= 1'b0;
  foreach (held[idx]) wait_read(held[idx], 200, "rd_hold released");
  drain();
  sweep();
endtask

// A held miss is sent at once when a stash write, or a request of another
// partition, parks behind it
task automatic test_rd_exempt();
  la_t  line [$];
  bw_vec.rd_hold[1] <= 1'b1;

  // Stash write
  fresh_lines(line, 1, 3'd1);
  send(line[0], OP_READ);
  expect_no_read(line, 60, "exempt, before the stash write");
  line_src[line[0]] = src_t'(SRC_STASH);
  u_mem.stash_line[line[0]] = 1'b1;
  send(line[0], OP_WRITE, random_mask(), random_line());
  wait_read(line[0], 100, "stash write parked");
  wait_answered(line[0]);

  // Host read of another partition, through an aliasing window
  fresh_lines(line, 1, 3'd1);
  send(line[0], OP_READ);
  expect_no_read(line, 60, "exempt, before the other partition");
  line_part[line[0]] = 3'd2;
  send(line[0], OP_READ);
  line_part[line[0]] = 3'd1;
  wait_read(line[0], 100, "other partition parked");
  wait_answered(line[0]);

  // A second read of the held partition keeps the hold
  fresh_lines(line, 1, 3'd1);
  send(line[0], OP_READ);
  wait_cycles(20);
  send(line[0], OP_READ);
  expect_no_read(line, 100, "same partition parked");
  bw_vec.rd_hold[1] <= 1'b0;
  wait_read(line[0], 100, "hold released");
  drain();
  sweep();
endtask

// Over-budget reads and write-backs wait below the rest while memory
// refuses them, and go last once it opens
task automatic test_bw_low();
  la_t         low  [$];
  la_t         norm [$];
  la_t         held;
  int unsigned first_low;
  logic        done;
  cfg.age_limit <= 8'd255;

  // Line reads
  bw_vec.rd_low[1] <= 1'b1;
  u_mem.rd_ready_pct = 0;
  wait_cycles(2);
  fresh_lines(low, 3, 3'd1);
  fresh_lines(norm, 3, 3'd0);
  foreach (low[idx]) send(low[idx], OP_READ);
  foreach (norm[idx]) send(norm[idx], OP_READ);
  while (host_q.size() != 0 || host_valid) @(posedge clk);
  wait_cycles(16);
  held = mem_rd.la;
  rd_order.delete();
  rd_order_on = 1'b1;
  u_mem.rd_ready_pct = 100;
  done = 1'b0;
  for (int unsigned count = 0; count < 200 && !done; count++) begin
    @(posedge clk);
    done = rd_order.size() >= 6;
  end
  rd_order_on = 1'b0;
  if (!done || rd_order[0] != held) begin
    fail("line reads: order not seen");
  end else begin
    for (int unsigned idx = 1; idx < 4; idx++) begin
      if (!(rd_order[idx] inside {norm}))
        fail($sformatf("line reads: over-budget line %h sent in place %0d", rd_order[idx], idx));
    end
  end
  bw_vec.rd_low[1] <= 1'b0;
  u_mem.rd_ready_pct = 80;
  drain();

  // Write-backs, two of which already sit in the sender's queue
  bw_vec.wr_low[1] <= 1'b1;
  u_mem.wr_ready_pct = 0;
  wait_cycles(2);
  fresh_lines(low, 3, 3'd1);
  fresh_lines(norm, 3, 3'd0);
  foreach (low[idx]) send(low[idx], OP_BYP_WRITE, random_mask(), random_line());
  foreach (norm[idx]) send(norm[idx], OP_BYP_WRITE, random_mask(), random_line());
  while (host_q.size() != 0 || host_valid || pending.size() != 0) @(posedge clk);
  wait_cycles(16);
  wr_order.delete();
  wr_order_on = 1'b1;
  u_mem.wr_ready_pct = 100;
  done = 1'b0;
  for (int unsigned count = 0; count < 200 && !done; count++) begin
    @(posedge clk);
    done = wr_order.size() >= 6;
  end
  wr_order_on = 1'b0;
  if (!done) begin
    fail("write-backs: order not seen");
  end else begin
    first_low = 6;
    for (int unsigned idx = 2; idx < 6; idx++) begin
      if (first_low == 6 && (wr_order[idx] inside {low})) first_low = idx;
      if (first_low < idx && (wr_order[idx] inside {norm}))
        fail($sformatf("write-backs: line %h sent after an over-budget one", wr_order[idx]));
    end
  end
  bw_vec.wr_low[1] <= 1'b0;
  u_mem.wr_ready_pct = 80;
  cfg.age_limit <= 8'd64;
  drain();
  sweep();
endtask

// The at-cap bit of a held partition rises at four held misses and falls
// when the hold ends. Other partitions' bits stay clear.
task automatic test_at_cap();
  la_t lines[$];
  la_t more [$];
  bw_vec.rd_hold[1] <= 1'b1;
  fresh_lines(lines, 3, 3'd1);
  foreach (lines[idx]) send(lines[idx], OP_READ);
  wait_cycles(30);
  if (at_cap != '0) fail($sformatf("at-cap bits %b with 3 held misses", at_cap));
  fresh_lines(more, 1, 3'd1);
  send(more[0], OP_READ);
  wait_cycles(30);
  if (at_cap != 8'b0000_0010) fail($sformatf("at-cap bits %b with 4 held misses", at_cap));
  fresh_lines(more, 2, 3'd1);
  foreach (more[idx]) send(more[idx], OP_READ);
  wait_cycles(30);
  if (at_cap != 8'b0000_0010) fail($sformatf("at-cap bits %b with 6 held misses", at_cap));
  bw_vec.rd_hold[1] <= 1'b0;
  wait_cycles(30);
  if (at_cap != '0) fail($sformatf("at-cap bits %b after the hold", at_cap));
  drain();
  sweep();
endtask

// ============================================================================
// Issue window
// ============================================================================

// Cycle of the first memory read of each line
longint first_read_sent[la_t];

always @(posedge clk) begin
  if (rst_n && mem_rd_valid && mem_rd_ready && !first_read_sent.exists(mem_rd.la))
    first_read_sent[mem_rd.la] = cycle;
end

task automatic send_one(input la_t la, input hly_op_e op, input mask_t mask, input line_t data,
                        output int unsigned serial);
  send(la, op, mask, data);
  serial = last_serial;
endtask

task automatic wait_serial(input int unsigned serial, input int unsigned limit, output logic done);
  done = answer_cycle.exists(serial);
  for (int unsigned count = 0; count < limit && !done; count++) begin
    @(posedge clk);
    done = answer_cycle.exists(serial);
  end
endtask

function automatic logic answered_first(input int unsigned first, input int unsigned second);
  return answer_cycle.exists(first) &&
      (!answer_cycle.exists(second) || answer_cycle[first] < answer_cycle[second]);
endfunction

// Read misses of fresh lines whose fills memory keeps, until the given
// numbers of stash and host reads wait at memory. The stash reads go first,
// because once host reads hold MSHRs the stash may not reach its full pool.
task automatic hold_mshrs(input int unsigned host_count, input int unsigned stash_count,
                          output la_t lines[$]);
  int unsigned target;
  int unsigned waited;
  lines.delete();
  u_mem.hold_fills = 1'b1;
  target = u_mem.out_stash + stash_count;
  for (int unsigned index = 0; index < stash_count; index++) begin
    lines.push_back(fresh_line((index * 9 + 4) % SETS, 1'b1));
    send(lines[$], OP_READ);
  end
  for (waited = 0; waited < 1000 && u_mem.out_stash < target; waited++) @(posedge clk);
  if (u_mem.out_stash < target)
    fail($sformatf(
         "%0d stash reads wait at memory, %0d not sent", u_mem.out_stash, target - u_mem.out_stash
         ));
  target = u_mem.out_host + host_count;
  for (int unsigned index = 0; index < host_count; index++) begin
    lines.push_back(fresh_line((index * 9 + 6) % SETS));
    send(lines[$], OP_READ);
  end
  for (waited = 0; waited < 1000 && u_mem.out_host < target; waited++) @(posedge clk);
  if (u_mem.out_host < target)
    fail($sformatf(
         "%0d host and %0d stash reads wait at memory, %0d host reads not sent",
         u_mem.out_host,
         u_mem.out_stash,
         target - u_mem.out_host
         ));
endtask

// Bypass writes of fresh lines whose B responses memory keeps, until every
// write-back entry is in flight
task automatic hold_wbb(output la_t lines[$]);
  int unsigned waited;
  lines.delete();
  u_mem.hold_acks    = 1'b1;
  u_mem.wr_ready_pct = 100;
  for (int unsigned index = 0; index < WBB_ENTRIES; index++) begin
    lines.push_back(fresh_line((index * 11 + 6) % SETS));
    send(lines[$], OP_BYP_WRITE, random_mask(), random_line());
  end
  for (waited = 0; waited < 1000 && u_mem.outstanding_writes() < WBB_ENTRIES; waited++)
    @(posedge clk);
  if (u_mem.outstanding_writes() != WBB_ENTRIES)
    fail($sformatf(
         "%0d write-backs in flight, %0d expected", u_mem.outstanding_writes(), WBB_ENTRIES));
  foreach (lines[idx]) wait_answered(lines[idx]);
  u_mem.wr_ready_pct = 80;
endtask

// ----------------------------------------------------------------------------
// Passing
// ----------------------------------------------------------------------------

// An op of the busy set issues, an older request of that set waits behind
// it, and a younger request of one class goes to a free set. Both requests
// are hits of one op, answered in issue order, so the younger one is
// answered first only if it passed.
task automatic pass_interlock(input logic stash, input hly_op_e op, input logic corrected,
                              output logic passed);
  int unsigned set_busy;
  int unsigned set_free;
  la_t         first;
  la_t         older;
  la_t         younger;
  int unsigned serial_first;
  int unsigned serial_older;
  int unsigned serial_younger;
  set_busy = fresh_set();
  set_free = fresh_set();
  first    = fresh_line(set_busy, stash);
  older    = fresh_line(set_busy, stash);
  younger  = fresh_line(set_free, stash);
  send(first, OP_READ);
  send(older, OP_READ);
  send(younger, OP_READ);
  drain();

  // A corrected read keeps its set held until the correction issues
  if (corrected) flip_word_all_ways(set_busy, 3, 21);
  send_one(first, OP_READ, '1, '0, serial_first);
  send_one(older, op, '1, random_line(), serial_older);
  send_one(younger, op, '1, random_line(), serial_younger);
  drain();
  passed = answered_first(serial_younger, serial_older);
  if (!passed)
    $display(
        "%s: %s %s of set %0d answered in cycle %0d, the older one of busy set %0d in %0d",
        test_name,
        stash ? "stash" : "host",
        op.name(),
        set_free,
        answer_cycle[serial_younger],
        set_busy,
        answer_cycle[serial_older]
    );
endtask

// The older request is a write that finds every write-back entry in flight
// with its B held, the younger one a read hit of a free set
task automatic pass_wbb(input logic stash, output logic passed);
  int unsigned set_busy;
  int unsigned set_free;
  la_t         older;
  la_t         younger;
  la_t         held           [$];
  int unsigned serial_older;
  int unsigned serial_younger;
  set_busy = fresh_set();
  set_free = fresh_set();
  older    = fresh_line(set_busy, stash);
  younger  = fresh_line(set_free, stash);
  send(older, OP_READ);
  send(younger, OP_READ);
  drain();

  hold_wbb(held);
  send_one(older, OP_WRITE, stash ? '1 : random_mask(), random_line(), serial_older);
  send_one(younger, OP_READ, '1, '0, serial_younger);
  wait_serial(serial_younger, 300, passed);
  if (!passed)
    $display(
        "%s: %s read of set %0d not answered beside a write waiting for a buffer entry",
        test_name,
        stash ? "stash" : "host",
        set_free
    );
  if (answer_cycle.exists(serial_older))
    fail($sformatf("write of line %h answered with every write-back entry held", older));
  u_mem.hold_acks = 1'b0;
  drain();
endtask

// The older request is a read miss that finds every MSHR of its class held,
// the younger one a full-line write of a free set, which needs no MSHR
task automatic pass_mshr(input logic stash, input logic younger_hits, output logic passed);
  int unsigned set_busy;
  int unsigned set_free;
  la_t         older;
  la_t         younger;
  la_t         held           [$];
  int unsigned serial_older;
  int unsigned serial_younger;
  set_busy = fresh_set();
  set_free = fresh_set();
  older    = fresh_line(set_busy, stash);
  younger  = fresh_line(set_free, stash);
  if (younger_hits) begin
    send(younger, OP_READ);
    drain();
  end

  if (stash) hold_mshrs(0, STASH_MSHRS, held);
  else hold_mshrs(MSHRS, 0, held);
  send_one(older, OP_READ, '1, '0, serial_older);
  send_one(younger, OP_WRITE, '1, random_line(), serial_younger);
  wait_serial(serial_younger, 300, passed);
  if (!passed)
    $display(
        "%s: %s full-line write of set %0d not answered beside a read waiting for an MSHR",
        test_name,
        stash ? "stash" : "host",
        set_free
    );
  if (answer_cycle.exists(serial_older) || first_read_sent.exists(older))
    fail($sformatf("read of line %h issued with every MSHR of its class held", older));
  u_mem.hold_fills = 1'b0;
  drain();
endtask

typedef enum int {
  HELD_SET,
  HELD_CORRECTION,
  HELD_WBB,
  HELD_MSHR,
  HELD_KINDS
} held_e;

string held_name[HELD_KINDS] = '{
    "the set interlock",
    "a queued correction",
    "every write-back entry",
    "every MSHR of its class"
};

// Rounds in which the younger request passed, by what held the older one
// and by class
task automatic test_window_pass();
  int unsigned passed_count[HELD_KINDS][2];
  int unsigned round_count [HELD_KINDS][2];
  int unsigned rounds;
  logic        passed;
  held_e       held;
  host_valid_pct  = 100;
  stash_valid_pct = 100;
  rsp_ready_pct   = 100;
  allow_ecc_corr  = 1'b1;
  foreach (passed_count[kind, stash]) begin
    passed_count[kind][stash] = 0;
    round_count[kind][stash]  = 0;
  end
  for (int unsigned kind = 0; kind < HELD_KINDS; kind++) begin
    held   = held_e'(kind);
    rounds = held inside {HELD_SET, HELD_CORRECTION} ? 8 : 4;
    for (int unsigned round = 0; round < rounds; round++) begin
      case (held)
        HELD_WBB: pass_wbb(round % 2, passed);
        HELD_MSHR: pass_mshr(round % 2, round / 2, passed);
        default:
        pass_interlock(round % 2, (round / 2) % 2 == 0 ? OP_READ : OP_WRITE,
                       held == HELD_CORRECTION, passed);
      endcase
      round_count[held][round%2]++;
      passed_count[held][round%2] += passed;
    end
  end
  for (int unsigned kind = 0; kind < HELD_KINDS; kind++) begin
    for (int unsigned stash = 0; stash < 2; stash++) begin
      $display("%s: %s class, older request held by %s: younger one passed in %0d of %0d rounds",
               test_name, stash ? "stash" : "host", held_name[kind], passed_count[kind][stash],
               round_count[kind][stash]);
      if (passed_count[kind][stash] != round_count[kind][stash])
        fail($sformatf(
             "%s class, older request held by %s: %0d of %0d younger requests did not pass",
             stash ? "stash" : "host",
             held_name[kind],
             round_count[kind][stash] - passed_count[kind][stash],
             round_count[kind][stash]
             ));
    end
  end
  sweep();
endtask

// ----------------------------------------------------------------------------
// Requests of one set
// ----------------------------------------------------------------------------

// The older request of set S waits for a resource that the younger request
// of set S does not need. The younger one must stay behind it.
task automatic same_set_pair(input logic stash, input logic by_mshr);
  int unsigned set;
  la_t         older;
  la_t         younger;
  la_t         held           [$];
  int unsigned serial_older;
  int unsigned serial_younger;
  set     = fresh_set();
  older   = fresh_line(set, stash);
  younger = fresh_line(set, stash);
  if (!by_mshr) send(older, OP_READ);
  send(younger, OP_READ);
  drain();

  if (by_mshr) begin
    if (stash) hold_mshrs(0, STASH_MSHRS, held);
    else hold_mshrs(MSHRS, 0, held);
    send_one(older, OP_READ, '1, '0, serial_older);
    send_one(younger, OP_WRITE, '1, random_line(), serial_younger);
  end else begin
    hold_wbb(held);
    send_one(older, OP_WRITE, stash ? '1 : random_mask(), random_line(), serial_older);
    send_one(younger, OP_READ, '1, '0, serial_younger);
  end
  wait_cycles(300);
  if (answer_cycle.exists(serial_younger))
    fail($sformatf(
         "%s %s of line %h in set %0d answered while the older %s of line %h could not issue",
         stash ? "stash" : "host",
         by_mshr ? "full-line write" : "read",
         younger,
         set,
         by_mshr ? "read" : "write",
         older
         ));
  u_mem.hold_fills = 1'b0;
  u_mem.hold_acks  = 1'b0;
  drain();
  if (by_mshr && first_read_sent.exists(
          older
      ) && first_read_sent[older] > answer_cycle[serial_younger])
    fail($sformatf("line %h answered before the older read of line %h was sent", younger, older));
endtask

// Host reads, partial and full writes and stash full-line writes over a few
// sets, with fills held now and then so that requests wait for MSHRs
task automatic test_window_same_set();
  logic    storm_done;
  la_t     la;
  hly_op_e op;
  mask_t   mask;
  make_pools(2 + $urandom_range(1), 4, 2, $urandom_range(SETS - 1));
  storm_done = 1'b0;
  fork
    begin
      for (int unsigned phase = 0; phase < 8; phase++) begin
        host_valid_pct     = $urandom_range(30, 100);
        stash_valid_pct    = $urandom_range(30, 100);
        rsp_ready_pct      = $urandom_range(60, 100);
        u_mem.rd_delay_min = $urandom_range(4, 40);
        u_mem.rd_delay_max = u_mem.rd_delay_min + $urandom_range(200);
        for (int unsigned index = 0; index < 500; index++) begin
          if ($urandom_range(99) < 30) begin
            la = stash_lines[$urandom_range(stash_lines.size()-1)];
            op = pick_op(20, 0, 80, 0, 0, 0, mask);
          end else begin
            la = host_lines[$urandom_range(host_lines.size()-1)];
            op = pick_op(45, 30, 25, 0, 0, 0, mask);
          end
          send(la, op, mask, random_line());
          if ($urandom_range(3) == 0) wait_cycles($urandom_range(6));
        end
      end
      storm_done = 1'b1;
    end
    while (!storm_done) begin
      wait_cycles($urandom_range(100, 200));
      u_mem.hold_fills = 1'b1;
      wait_cycles($urandom_range(20, 80));
      u_mem.hold_fills = 1'b0;
    end
  join
  drain();

  host_valid_pct     = 100;
  stash_valid_pct    = 100;
  rsp_ready_pct      = 100;
  u_mem.rd_delay_min = 10;
  u_mem.rd_delay_max = 80;
  u_mem.rd_ready_pct = 100;
  for (int unsigned round = 0; round < 8; round++) same_set_pair(round % 2, (round / 2) % 2);
  sweep();
endtask

// ----------------------------------------------------------------------------
// Write data of a passing write
// ----------------------------------------------------------------------------

// A partial write of line X in a busy set waits while writes of lines Y and
// Z in a free set pass it, with stash full-line writes of both sets among
// them. The read-back of every line is checked against the image.
task automatic data_round(input logic by_mshr, output logic passed);
  int unsigned set_busy;
  int unsigned set_free;
  la_t         first;
  la_t         line_x;
  la_t         line_y;
  la_t         line_z;
  la_t         stash_busy;
  la_t         stash_free;
  la_t         held        [$];
  int unsigned serial_x;
  int unsigned serial_y;
  int unsigned serial_z;
  int unsigned serial_stash[2];
  logic        done;
  set_busy   = fresh_set();
  set_free   = fresh_set();
  first      = fresh_line(set_busy);
  line_x     = fresh_line(set_busy);
  line_y     = fresh_line(set_free);
  line_z     = fresh_line(set_free);
  stash_busy = fresh_line(set_busy, 1'b1);
  stash_free = fresh_line(set_free, 1'b1);
  send(first, OP_READ);
  send(line_x, OP_READ);
  send(line_y, OP_WRITE, random_mask(), random_line());
  if ($urandom_range(1) == 0) send(line_z, OP_READ);
  if ($urandom_range(1) == 0) send(stash_busy, OP_WRITE, '1, random_line());
  drain();

  if (by_mshr) hold_mshrs(MSHRS, 0, held);
  else send(first, OP_READ);
  send_one(line_x, OP_WRITE, random_mask(), random_line(), serial_x);
  send_one(stash_busy, OP_WRITE, '1, random_line(), serial_stash[0]);
  send_one(line_y, OP_WRITE, by_mshr ? '1 : random_mask(), random_line(), serial_y);
  send_one(stash_free, OP_WRITE, '1, random_line(), serial_stash[1]);
  send_one(line_z, OP_WRITE, '1, random_line(), serial_z);
  if (by_mshr) begin
    wait_serial(serial_z, 300, done);
    passed = answer_cycle.exists(serial_y) && !answer_cycle.exists(serial_x);
    u_mem.hold_fills = 1'b0;
  end
  drain();
  if (!by_mshr) passed = answered_first(serial_y, serial_x);
  if (verbose)
    $display(
        "%0d: data round, X %0d, Y %0d, Z %0d, stash %0d %0d",
        cycle,
        answer_cycle[serial_x],
        answer_cycle[serial_y],
        answer_cycle[serial_z],
        answer_cycle[serial_stash[0]],
        answer_cycle[serial_stash[1]]
    );

  send(line_x, OP_READ);
  send(line_y, OP_READ);
  send(line_z, OP_READ);
  send(stash_busy, OP_READ);
  send(stash_free, OP_READ);
  drain();
endtask

task automatic test_window_data();
  int unsigned passed_count[2];
  logic        passed;
  host_valid_pct  = 100;
  stash_valid_pct = 100;
  rsp_ready_pct   = 100;
  passed_count    = '{0, 0};
  for (int unsigned round = 0; round < 18; round++) begin
    data_round(round >= 12, passed);
    if (passed) passed_count[round>=12]++;
  end
  $display("%s: partial write passed in %0d of 12 interlock rounds and %0d of 6 MSHR rounds",
           test_name, passed_count[0], passed_count[1]);
  if (passed_count[0] == 0) fail("no write passed a partial write held by the set interlock");
  if (passed_count[1] == 0) fail("no full-line write passed a partial write held for an MSHR");
  sweep();
endtask

// ----------------------------------------------------------------------------
// Two installs of one set
// ----------------------------------------------------------------------------

// Ways taken before the pair arrives, and the partitions of the pair
typedef enum int {
  SET_EMPTY,
  SET_FULL_CLEAN,
  SET_FULL_DIRTY,
  SET_PART1_DIRTY,
  SET_ONE_WAY,
  SET_ONE_FREE,
  SET_SPLIT,
  SET_KINDS
} set_fill_e;

function automatic int unsigned ways_of(input part_t part);
  return $countones(cfg.part_mask[part]);
endfunction

// Lines of one partition installed in a set, dirty or clean
task automatic fill_ways(input int unsigned set, input part_t part, input int unsigned count,
                         input logic dirty);
  la_t la;
  for (int unsigned index = 0; index < count; index++) begin
    la = fresh_line(set, 1'b0, part);
    if (dirty) send(la, OP_WRITE, '1, random_line());
    else send(la, OP_READ);
  end
  drain();
endtask

la_t pair_lines[$];

// A stash and a host full-line write miss of two lines of one set, offered
// together, one cycle apart, or held together behind an op of their set
task automatic consec_round(input int unsigned round);
  set_fill_e   kind;
  int unsigned set;
  int unsigned offset;
  part_t       part_stash;
  part_t       part_host;
  part_t       part_block;
  la_t         blocker;
  la_t         line_stash;
  la_t         line_host;
  logic        done;
  kind   = set_fill_e'(round % SET_KINDS);
  offset = (round / SET_KINDS) % 4;
  set    = fresh_set();
  part_stash = 3'd0;
  part_host  = 3'd0;
  case (kind)
    SET_FULL_CLEAN: fill_ways(set, 3'd0, WAYS, 1'b0);
    SET_FULL_DIRTY: fill_ways(set, 3'd0, WAYS, 1'b1);
    SET_PART1_DIRTY: begin
      fill_ways(set, 3'd1, ways_of(3'd1), 1'b1);
      part_stash = 3'd1;
      part_host  = 3'd1;
    end
    SET_ONE_WAY: begin
      fill_ways(set, 3'd3, 1, round % 2);
      part_stash = 3'd3;
      part_host  = 3'd3;
    end
    SET_ONE_FREE: begin
      fill_ways(set, 3'd2, ways_of(3'd2) - 1, round % 2);
      part_stash = 3'd2;
      part_host  = 3'd2;
    end
    SET_SPLIT: begin
      fill_ways(set, 3'd1, ways_of(3'd1), 1'b1);
      fill_ways(set, 3'd2, ways_of(3'd2), 1'b0);
      part_stash = 3'd1;
      part_host  = 3'd2;
    end
    default: ;
  endcase
  // The read that holds the set takes a way outside the pair's partitions
  if (kind == SET_SPLIT) part_block = 3'd0;
  else if (part_host inside {3'd1, 3'd3}) part_block = 3'd2;
  else part_block = 3'd3;
  blocker    = fresh_line(set, offset == 3, part_block);
  line_stash = fresh_line(set, 1'b1, part_stash);
  line_host  = fresh_line(set, 1'b0, part_host);
  pair_lines.push_back(line_stash);
  pair_lines.push_back(line_host);
  if (offset >= 2) begin
    send(blocker, OP_READ);
    drain();
  end

  // Offsets: 0 together, 1 stash a cycle late, 2 and 3 behind a host or
  // stash read of the set
  if (offset >= 2) send(blocker, OP_READ);
  send(line_host, OP_WRITE, '1, random_line());
  if (offset == 1) wait_cycles(1);
  send(line_stash, OP_WRITE, '1, random_line());
  wait_answered_within(line_host, 2000, done);
  if (done) wait_answered_within(line_stash, 2000, done);
  if (!done) fail($sformatf("round %0d: full-line writes of set %0d not answered", round, set));

  // Read back, then push both out of the cache
  send(line_host, OP_READ);
  send(line_stash, OP_READ);
  drain();
  fill_ways(set, part_host, 3 * ways_of(part_host), 1'b0);
  if (part_stash != part_host) fill_ways(set, part_stash, 3 * ways_of(part_stash), 1'b0);
endtask

task automatic test_window_consec();
  longint      took;
  int unsigned evicted;
  host_valid_pct  = 100;
  stash_valid_pct = 100;
  rsp_ready_pct   = 100;
  for (int unsigned round = 0; round < 56; round++) consec_round(round);
  drain();
  evicted = 0;
  foreach (pair_lines[idx]) evicted += u_mem.writes_of.exists(pair_lines[idx]);
  $display("%s: %0d of %0d lines of the pairs written back on eviction", test_name, evicted,
           pair_lines.size());
  if (evicted == 0) fail("no line of the pairs was evicted");

  // Every dirty line, evicted or still held, must reach memory with the
  // image's bytes
  walk_run('{op: WALK_CLEAN, scope: WALK_ALL, part: '0, first: '0, last: '0},
           20 * SETS * (WAYS + 1), took);
  drain();
  foreach (host_lines[idx])
    if (memory_differs(host_lines[idx]))
      fail($sformatf("host line %h: memory differs from the image after a clean", host_lines[idx]));
  foreach (stash_lines[idx])
    if (memory_differs(stash_lines[idx]))
      fail($sformatf("stash line %h: memory differs from the image after a clean", stash_lines[idx]
           ));
  sweep();
endtask

// ----------------------------------------------------------------------------
// Full-line writes with every MSHR held
// ----------------------------------------------------------------------------

// Every MSHR waits for a held fill. Full-line writes of both classes that
// hit, install or park on a held MSHR are sent in turn. Hits and installs
// must all be answered before the fills return, and each queues behind the
// parks sent before it.
task automatic nomshr_round(input logic stash_pool);
  la_t         held    [$];
  la_t         held_by [2] [$];
  la_t         hits    [2] [$];
  la_t         misses  [2] [$];
  int unsigned serials [$];
  int unsigned set;
  int unsigned waiting;
  for (int unsigned index = 0; index < 4; index++) begin
    set = fresh_set();
    for (int unsigned stash = 0; stash < 2; stash++) begin
      hits[stash].push_back(fresh_line(set, stash));
      misses[stash].push_back(fresh_line(set, stash));
      if (stash == 0 && index % 2 == 0) send(hits[stash][$], OP_READ);
      else send(hits[stash][$], OP_WRITE, '1, random_line());
    end
  end
  drain();

  if (stash_pool) hold_mshrs(HOST_RD_MSHRS, STASH_MSHRS, held);
  else hold_mshrs(MSHRS, 0, held);
  foreach (held[idx]) held_by[line_src[held[idx]]==SRC_STASH].push_back(held[idx]);

  serials.delete();
  for (int unsigned index = 0; index < 4; index++) begin
    for (int unsigned stash = 0; stash < 2; stash++) begin
      if (held_by[stash].size() > index) send(held_by[stash][index], OP_WRITE, '1, random_line());
      send(hits[stash][index], OP_WRITE, '1, random_line());
      serials.push_back(last_serial);
      send(misses[stash][index], OP_WRITE, '1, random_line());
      serials.push_back(last_serial);
    end
  end
  for (int unsigned count = 0; count < 600; count++) begin
    waiting = 0;
    foreach (serials[idx]) if (!answer_cycle.exists(serials[idx])) waiting++;
    if (waiting == 0) break;
    @(posedge clk);
  end
  if (waiting != 0)
    fail($sformatf(
         "%0d of %0d full-line write hits and installs not answered, every MSHR held",
         waiting,
         serials.size()
         ));
  u_mem.hold_fills = 1'b0;
  drain();

  foreach (held[idx]) send(held[idx], OP_READ);
  for (int unsigned stash = 0; stash < 2; stash++) begin
    for (int unsigned index = 0; index < hits[stash].size(); index++) begin
      send(hits[stash][index], OP_READ);
      send(misses[stash][index], OP_READ);
    end
  end
  drain();
endtask

task automatic test_window_nomshr();
  host_valid_pct = 100;
  stash_valid_pct = 100;
  rsp_ready_pct = 100;
  u_mem.rd_ready_pct = 100;
  for (int unsigned round = 0; round < 6; round++) nomshr_round(round % 2);
  sweep();
endtask

// ============================================================================
// Stash share
// ============================================================================

// A fill or replay waits for at most one waited stash op, the interlock of
// that op's set, and the wait that held before the stash share. The last is
// the 5 cycles of the quiet MSHR proof, which takes the port slots to be
// free, so up to one template of slots is added for ops already issued.
// The offer is turned away once after an op of its set, and the answer
// comes HIT_ANSWER cycles after the issue as for a read hit.
localparam int unsigned TEMPLATE      = 4;
localparam int unsigned INTERLOCK     = 7;
localparam int unsigned PROOF_WAIT    = 5;
localparam int unsigned HIT_ANSWER    = 7;
localparam int unsigned FILL_CAPTURE  = 1;
localparam int unsigned STASH_OP      = 1;
localparam int unsigned OFFER_AGAIN   = 1;
localparam int unsigned FILL_WAIT     = PROOF_WAIT + TEMPLATE + STASH_OP + INTERLOCK + OFFER_AGAIN;
localparam int unsigned FILL_ANSWER   = FILL_CAPTURE + FILL_WAIT + HIT_ANSWER;

// A replay is ready once the fill op has passed its last stage (the late
// data write in stage 8), one cycle after the primary's answer.
localparam int unsigned REPLAY_ANSWER = 8 - HIT_ANSWER + FILL_WAIT + HIT_ANSWER;

// Cycle of the latest fill of each line at the fill input
longint fill_seen[la_t];

always @(posedge clk) begin
  if (rst_n && fill_valid) fill_seen[u_mem.rd_la[fill.id]] = cycle;
end

// Cycle of every B response at the slice
longint ack_seen[$];

always @(posedge clk) begin
  if (rst_n && wr_ack_valid) ack_seen.push_back(cycle);
end

// Wait for the answers of a list of requests
task automatic wait_serials(input int unsigned serials[$], input int unsigned limit,
                            output logic done);
  done = 1'b0;
  for (int unsigned count = 0; count < limit && !done; count++) begin
    @(posedge clk);
    done = 1'b1;
    foreach (serials[idx]) if (!answer_cycle.exists(serials[idx])) done = 1'b0;
  end
endtask

function automatic int unsigned count_answered(input int unsigned serials[$]);
  int unsigned count;
  count = 0;
  foreach (serials[idx]) count += answer_cycle.exists(serials[idx]);
  return count;
endfunction

// A full-line write of a one-way partition leaves a dirty line in the set,
// so the next install of that partition there must write it back
task automatic dirty_victim(input int unsigned set, input part_t part);
  la_t la;
  la = fresh_line(set, 1'b0, part);
  send(la, OP_WRITE, '1, random_line());
endtask

// ----------------------------------------------------------------------------
// Waited stash writes against a backlog of fills
// ----------------------------------------------------------------------------

// Read misses of sets of their own wait for fills that memory releases
// together. A stash write and three stash read hits reach the window while
// the fills are on offer. A fill answers its primary read, and a read hit is
// answered a fixed time after its issue, so the answers of the read hits and
// fills are in issue order. The answer time of a write is not given, so the
// write is checked only against fills that waited well behind it.
task automatic share_round(input int unsigned round, output int unsigned passed,
                           output int unsigned pairs);
  la_t         reads       [$];
  la_t         stash       [$];
  int unsigned fill_serial [$];
  int unsigned stash_serial[$];
  la_t         fill_line   [int];
  int unsigned serial;
  int unsigned returned;
  int unsigned between;
  int unsigned later;
  longint      waited_at;
  longint      first_fill;
  logic        done;

  // Stash lines to hit
  for (int unsigned index = 12; index < 16; index++) begin
    stash.push_back(fresh_line((round * 16 + index) % SETS, 1'b1));
    if (index > 12) send(stash[$], OP_WRITE, '1, random_line());
  end
  drain();

  // Misses held at memory
  u_mem.hold_fills   = 1'b1;
  u_mem.rd_delay_min = 2;
  u_mem.rd_delay_max = 4;
  for (int unsigned index = 0; index < 12; index++) begin
    reads.push_back(fresh_line((round * 16 + index) % SETS));
    send_one(reads[$], OP_READ, '1, '0, serial);
    fill_serial.push_back(serial);
    fill_line[serial] = reads[$];
  end
  for (int unsigned count = 0; count < 400 && u_mem.out_host < reads.size(); count++)
    @(posedge clk);
  if (u_mem.out_host != reads.size())
    fail($sformatf("round %0d: %0d of %0d misses read from memory", round, u_mem.out_host,
                   reads.size()));
  wait_cycles(10);

  // Fills one a cycle, stash writes once three have arrived
  first_fill = cycle;
  u_mem.hold_fills = 1'b0;
  returned = 0;
  while (returned < 3 + round % 3) begin
    @(posedge clk);
    if (fill_valid) returned++;
  end
  foreach (stash[idx]) begin
    if (idx == 0) send_one(stash[idx], OP_WRITE, '1, random_line(), serial);
    else send_one(stash[idx], OP_READ, '1, '0, serial);
    stash_serial.push_back(serial);
  end
  wait_serials(fill_serial, 600, done);
  if (done) wait_serials(stash_serial, 600, done);
  if (!done) begin
    fail($sformatf("round %0d: %0d of %0d fills and %0d of 4 stash writes answered", round,
                   count_answered(fill_serial), fill_serial.size(), count_answered(stash_serial)));
    passed = 0;
    pairs  = 0;
    return;
  end

  // The first stash write went ahead of the fills on offer when it had waited
  waited_at = accept_cycle[stash_serial[0]] + STASH_WAIT;
  passed = 0;
  foreach (fill_serial[idx]) begin
    if (fill_seen[fill_line[fill_serial[idx]]] < waited_at - 1 &&
        answer_cycle[fill_serial[idx]] > answer_cycle[stash_serial[0]])
      passed++;
  end
  if (verbose) begin
    $display("%0d: round %0d, fills from %0d, stash accepted %0d, waited %0d, answered %0d",
             cycle, round, first_fill, accept_cycle[stash_serial[0]], waited_at,
             answer_cycle[stash_serial[0]]);
    foreach (fill_serial[idx])
      $display("  fill %h returned %0d answered %0d", fill_line[fill_serial[idx]],
               fill_seen[fill_line[fill_serial[idx]]], answer_cycle[fill_serial[idx]]);
    foreach (stash_serial[idx])
      $display("  stash %0d accepted %0d answered %0d", idx, accept_cycle[stash_serial[idx]],
               answer_cycle[stash_serial[idx]]);
  end
  if (passed == 0)
    fail($sformatf(
         "round %0d: waited stash write answered in cycle %0d, after every fill returned before cycle %0d",
         round, answer_cycle[stash_serial[0]], waited_at - 1));

  // Alternation of the read hits, while a fill returned before that point
  // was still waiting
  pairs = 0;
  for (int unsigned idx = 1; idx + 1 < stash_serial.size(); idx++) begin
    between = 0;
    later   = 0;
    foreach (fill_serial[fill_idx]) begin
      serial = fill_serial[fill_idx];
      if (answer_cycle[serial] > answer_cycle[stash_serial[idx]] &&
          answer_cycle[serial] < answer_cycle[stash_serial[idx+1]])
        between++;
      if (fill_seen[fill_line[serial]] < waited_at - 1 &&
          answer_cycle[serial] > answer_cycle[stash_serial[idx+1]])
        later++;
    end
    if (later != 0) pairs++;
    if (later != 0 && between == 0)
      fail($sformatf("round %0d: stash reads %0d and %0d answered with no fill between them (cycles %0d and %0d)",
                     round, idx, idx + 1, answer_cycle[stash_serial[idx]],
                     answer_cycle[stash_serial[idx+1]]));
  end

  send(stash[0], OP_READ);
  drain();
endtask

task automatic test_stash_share();
  int unsigned passed;
  int unsigned pairs;
  int unsigned total;
  int unsigned total_pairs;
  host_valid_pct     = 100;
  stash_valid_pct    = 100;
  rsp_ready_pct      = 100;
  u_mem.rd_ready_pct = 100;
  total       = 0;
  total_pairs = 0;
  for (int unsigned round = 0; round < 6; round++) begin
    share_round(round, passed, pairs);
    total += passed;
    total_pairs += pairs;
  end
  $display("%s: the waited stash write passed %0d fills in 6 rounds, %0d read pairs met a fill backlog",
           test_name, total, total_pairs);
  if (total != 0 && total_pairs == 0) fail("no pair of waited stash reads met a waiting fill");
  sweep();
endtask

// ----------------------------------------------------------------------------
// Fill and replay bound under a continuous stash load
// ----------------------------------------------------------------------------

// Read misses wait at memory, some in the sets of the stash pool and some
// with a second read parked on them. Stash writes to three sets then arrive
// at full rate, which the set interlock holds to three ops in eight cycles,
// so the window stays full of waited entries. Fills are let go one at a
// time, or two of different sets, and each group is answered before the
// next, because the wait of the MSHR proof covers two MSHRs and no other
// fill of the same set.
task automatic test_stash_fill_bound();
  int unsigned stash_set    [3];
  la_t         stash_pool   [$];
  la_t         primary      [$];
  int unsigned primary_serial[$];
  int unsigned parked_serial[int];
  int unsigned parked       [$];
  int unsigned order        [$];
  int unsigned group        [$];
  int unsigned waiting      [$];
  int unsigned serial;
  int unsigned stalled;
  int unsigned watched;
  int unsigned stash_before;
  int unsigned worst_fill;
  int unsigned worst_replay;
  int unsigned gap;
  la_t         la;
  logic        stream_on;
  logic        done;
  host_valid_pct     = 100;
  stash_valid_pct    = 100;
  rsp_ready_pct      = 100;
  u_mem.rd_ready_pct = 100;
  u_mem.rd_delay_min = 2;
  u_mem.rd_delay_max = 4;

  // Stash lines in ways 4 to 15, host lines in ways 0 to 3
  foreach (stash_set[idx]) begin
    stash_set[idx] = fresh_set();
    for (int unsigned line = 0; line < 6; line++)
      stash_pool.push_back(fresh_line(stash_set[idx], 1'b1, 3'd2));
  end

  // Misses, four in each stash set and twelve elsewhere
  u_mem.hold_fills = 1'b1;
  for (int unsigned index = 0; index < 24; index++) begin
    if (index < 12) la = fresh_line(stash_set[index%3], 1'b0, 3'd1);
    else la = fresh_line(fresh_set(), 1'b0, 3'd0);
    primary.push_back(la);
    send_one(la, OP_READ, '1, '0, serial);
    primary_serial.push_back(serial);
    if (index % 3 == 1) begin
      send_one(la, OP_READ, '1, '0, serial);
      parked_serial[primary_serial.size()-1] = serial;
    end
  end
  for (int unsigned count = 0; count < 400 && u_mem.out_host < primary.size(); count++)
    @(posedge clk);
  if (u_mem.out_host != primary.size())
    fail($sformatf("%0d of %0d misses read from memory", u_mem.out_host, primary.size()));
  while (host_q.size() != 0 || host_valid) @(posedge clk);
  wait_cycles(20);

  // Stash stream
  stream_on = 1'b1;
  stash_before = answered;
  stalled = 0;
  watched = 0;
  fork
    while (stream_on) send(stash_pool[$urandom_range(stash_pool.size()-1)], OP_WRITE, '1,
                           random_line());
    begin
      wait_cycles(100);
      for (int unsigned index = 0; index < primary.size(); index++) order.push_back(index);
      order.shuffle();
      while (order.size() != 0) begin
        group.delete();
        group.push_back(order.pop_front());
        if (order.size() != 0 && $urandom_range(3) == 0 &&
            set_of_line(primary[order[0]]) != set_of_line(primary[group[0]]))
          group.push_back(order.pop_front());
        waiting.delete();
        foreach (group[idx]) begin
          u_mem.fill_let_go[primary[group[idx]]] = 1'b1;
          waiting.push_back(primary_serial[group[idx]]);
          if (parked_serial.exists(group[idx])) waiting.push_back(parked_serial[group[idx]]);
        end
        wait_serials(waiting, 1000, done);
        if (!done) fail("fills not answered under the stash load");
        wait_cycles($urandom_range(5, 30));
      end
      wait_serials(primary_serial, 1000, done);
      if (!done) fail("fills not answered under the stash load");
      foreach (parked_serial[idx]) parked.push_back(parked_serial[idx]);
      wait_serials(parked, 1000, done);
      if (!done) fail("parked reads not answered under the stash load");
      stream_on = 1'b0;
    end
    while (stream_on) begin
      @(posedge clk);
      watched++;
      if (stash_valid && !stash_ready) stalled++;
    end
  join
  u_mem.hold_fills = 1'b0;
  drain();

  // Bounds
  worst_fill = 0;
  worst_replay = 0;
  foreach (primary_serial[idx]) begin
    serial = primary_serial[idx];
    if (!answer_cycle.exists(serial) || !fill_seen.exists(primary[idx])) begin
      fail($sformatf("line %h: no fill or no answer", primary[idx]));
      continue;
    end
    gap = int'(answer_cycle[serial] - fill_seen[primary[idx]]);
    if (gap > worst_fill) worst_fill = gap;
    if (gap > FILL_ANSWER)
      fail($sformatf("line %h: fill in cycle %0d answered in cycle %0d, %0d cycles, bound %0d",
                     primary[idx], fill_seen[primary[idx]], answer_cycle[serial], gap, FILL_ANSWER));
    if (parked_serial.exists(idx)) begin
      gap = int'(answer_cycle[parked_serial[idx]] - answer_cycle[serial]);
      if (gap > worst_replay) worst_replay = gap;
      if (gap > REPLAY_ANSWER)
        fail($sformatf("line %h: parked read answered %0d cycles after the primary, bound %0d",
                       primary[idx], gap, REPLAY_ANSWER));
    end
  end
  $display(
      "%s: %0d fills, longest fill to answer %0d (bound %0d), longest replay %0d (bound %0d), stash refused in %0d of %0d cycles, %0d stash writes answered",
      test_name, primary.size(), worst_fill, FILL_ANSWER, worst_replay, REPLAY_ANSWER, stalled,
      watched, answered - stash_before - primary.size() - parked_serial.size());

  // Three sets admit at most three stash ops in eight cycles
  if (2 * stalled < watched)
    fail($sformatf("stash input refused in only %0d of %0d cycles, the load did not hold", stalled,
                   watched));
  sweep();
endtask

// ----------------------------------------------------------------------------
// Write-back entries claimed by fills
// ----------------------------------------------------------------------------

// Each fill installs over a dirty line of a one-way partition. With every
// write-back entry in flight and its B held, the fills wait with aged stash
// writes beside them. B responses are let go one at a time, and each freed
// entry must serve a fill before any stash write.
task automatic test_wbb_claim();
  int unsigned sets       [$];
  la_t         reads      [$];
  la_t         stash      [$];
  la_t         held       [$];
  int unsigned read_serial[$];
  int unsigned stash_serial[$];
  int unsigned serial;
  int unsigned served;
  int unsigned served_now;
  int unsigned acks_before;
  longint      freed_at;
  longint      last_fill;
  logic        done;
  host_valid_pct  = 100;
  stash_valid_pct = 100;
  rsp_ready_pct   = 100;
  u_mem.rd_ready_pct = 100;
  u_mem.rd_delay_min = 2;
  u_mem.rd_delay_max = 4;

  // Dirty victims
  for (int unsigned index = 0; index < 6; index++) begin
    sets.push_back(fresh_set());
    dirty_victim(sets[$], 3'd3);
  end
  drain();

  // Every write-back entry in flight
  hold_wbb(held);

  // Read misses, then aged stash writes
  u_mem.hold_fills = 1'b1;
  foreach (sets[idx]) begin
    reads.push_back(fresh_line(sets[idx], 1'b0, 3'd3));
    send_one(reads[$], OP_READ, '1, '0, serial);
    read_serial.push_back(serial);
  end
  for (int unsigned count = 0; count < 400 && u_mem.out_host < reads.size(); count++)
    @(posedge clk);
  if (u_mem.out_host != reads.size())
    fail($sformatf("%0d of %0d misses read from memory", u_mem.out_host, reads.size()));
  for (int unsigned index = 0; index < 6; index++) begin
    stash.push_back(fresh_line(fresh_set(), 1'b1));
    send_one(stash[$], OP_WRITE, '1, random_line(), serial);
    stash_serial.push_back(serial);
  end
  wait_cycles(4 * STASH_WAIT);
  if (count_answered(stash_serial) != 0)
    fail($sformatf("%0d stash writes answered with every write-back entry in flight",
                   count_answered(stash_serial)));

  // Fills returned, all waiting for an entry
  u_mem.hold_fills = 1'b0;
  while (u_mem.out_host != 0) @(posedge clk);
  wait_cycles(4 * STASH_WAIT);
  if (count_answered(read_serial) != 0)
    fail($sformatf("%0d fills answered with every write-back entry in flight",
                   count_answered(read_serial)));

  // One B at a time
  served = 0;
  last_fill = cycle;
  while (served < reads.size()) begin
    acks_before = ack_seen.size();
    u_mem.acks_let_go = 1;
    while (ack_seen.size() == acks_before) @(posedge clk);
    freed_at = ack_seen[$];
    wait_cycles(FILL_ANSWER + 1);
    served_now = count_answered(read_serial) - served;
    if (served_now == 0)
      fail($sformatf("B response in cycle %0d: no fill answered within %0d cycles", freed_at,
                     FILL_ANSWER));
    if (count_answered(stash_serial) != 0)
      fail($sformatf("B response in cycle %0d: a stash write took an entry while %0d fills waited",
                     freed_at, reads.size() - served));
    foreach (read_serial[idx]) begin
      serial = read_serial[idx];
      if (answer_cycle.exists(serial) && answer_cycle[serial] > freed_at &&
          answer_cycle[serial] - freed_at > FILL_ANSWER)
        fail($sformatf("line %h answered %0d cycles after its entry was freed, bound %0d",
                       reads[idx], answer_cycle[serial] - freed_at, FILL_ANSWER));
    end
    if (served_now == 0 || count_answered(stash_serial) != 0) break;
    served += served_now;
  end

  // The stash once the fills are served
  u_mem.hold_acks = 1'b0;
  wait_serials(stash_serial, 200, done);
  if (!done)
    fail($sformatf("%0d of %0d stash writes answered 200 cycles after the B responses resumed",
                   count_answered(stash_serial), stash_serial.size()));
  wait_serials(read_serial, 200, done);
  foreach (read_serial[idx]) begin
    foreach (stash_serial[stash_idx]) begin
      if (answer_cycle.exists(stash_serial[stash_idx]) && answer_cycle.exists(read_serial[idx]) &&
          answer_cycle[stash_serial[stash_idx]] < answer_cycle[read_serial[idx]])
        fail($sformatf("stash write answered in cycle %0d before the waiting fill of %h (%0d)",
                       answer_cycle[stash_serial[stash_idx]], reads[idx],
                       answer_cycle[read_serial[idx]]));
    end
  end
  $display("%s: %0d fills served one B response at a time, %0d stash writes answered after them",
           test_name, served, count_answered(stash_serial));
  drain();
  claim_by_visits();
  sweep();
endtask

// Dirty lines of partition 5 wait for a clean walk's write-backs while every
// write-back entry is in flight and aged stash writes wait beside them. Each
// B response let go must be followed by a write-back of one of those lines,
// with no stash write answered until all of them have gone.
task automatic claim_by_visits();
  la_t         dirty       [$];
  la_t         stash       [$];
  la_t         held        [$];
  int unsigned stash_serial[$];
  int unsigned serial;
  int unsigned written;
  int unsigned acks_before;
  longint      took;
  logic        found;
  logic        done;

  // Dirty lines, then every entry in flight
  for (int unsigned index = 0; index < 3; index++) begin
    dirty.push_back(fresh_line(fresh_set(), 1'b0, 3'd5));
    send(dirty[$], OP_WRITE, '1, random_line());
  end
  drain();
  hold_wbb(held);
  u_mem.wr_ready_pct = 100;

  // Aged stash writes and a walk that stalls on its first write-back
  for (int unsigned index = 0; index < 4; index++) begin
    stash.push_back(fresh_line(fresh_set(), 1'b1));
    send_one(stash[$], OP_WRITE, '1, random_line(), serial);
    stash_serial.push_back(serial);
  end
  @(posedge clk);
  walk_cmd   <= '{op: WALK_CLEAN, scope: WALK_PART, part: 3'd5, first: '0, last: '0};
  walk_start <= 1'b1;
  @(posedge clk);
  walk_start <= 1'b0;
  wait_cycles(8 * SETS);
  if (count_answered(stash_serial) != 0)
    fail($sformatf("%0d stash writes answered with every write-back entry in flight",
                   count_answered(stash_serial)));

  // One B at a time
  wr_order.delete();
  wr_order_on = 1'b1;
  written = 0;
  while (written < dirty.size()) begin
    acks_before = ack_seen.size();
    u_mem.acks_let_go = 1;
    while (ack_seen.size() == acks_before) @(posedge clk);
    for (int unsigned count = 0; count < 8 * SETS && wr_order.size() == written; count++)
      @(posedge clk);
    if (wr_order.size() == written) begin
      fail($sformatf("B response in cycle %0d: no walk write-back followed", ack_seen[$]));
      break;
    end
    found = 1'b0;
    foreach (dirty[idx]) if (wr_order[written] == dirty[idx]) found = 1'b1;
    if (!found) fail($sformatf("write-back of %h took the entry freed in cycle %0d",
                               wr_order[written], ack_seen[$]));
    if (count_answered(stash_serial) != 0)
      fail($sformatf("B response in cycle %0d: a stash write took an entry while %0d walk write-backs waited",
                     ack_seen[$], dirty.size() - written));
    written++;
  end
  wr_order_on = 1'b0;

  // The stash once the walk has written back
  u_mem.hold_acks = 1'b0;
  u_mem.wr_ready_pct = 80;
  wait_serials(stash_serial, 200, done);
  if (!done)
    fail($sformatf("%0d of %0d stash writes answered 200 cycles after the B responses resumed",
                   count_answered(stash_serial), stash_serial.size()));
  while (!walk_done) @(posedge clk);
  $display("%s: %0d walk write-backs served one B response at a time", test_name, written);
  drain();
endtask

// ----------------------------------------------------------------------------
// Returned fills in the MSHR cap
// ----------------------------------------------------------------------------

// Returned fills of partition 3 wait at issue for a write-back entry, with
// no regulator hold. Partition 4 has three such fills throughout and must
// never reach its cap.
logic [PARTS-1:0] cap_seen;

always @(posedge clk) begin
  if (rst_n) cap_seen <= cap_seen | at_cap;
end

// Misses sent to memory, or held at their MSHRs, before any fill returns,
// because a request waits while a returned fill is on offer
task automatic cap_misses(input la_t lines[$], input logic sent);
  int unsigned target;
  target = u_mem.out_host + (sent ? lines.size() : 0);
  foreach (lines[idx]) send(lines[idx], OP_READ);
  for (int unsigned waited = 0; waited < 400; waited++) begin
    @(posedge clk);
    if (host_q.size() == 0 && !host_valid && u_mem.out_host == target) break;
  end
  if (u_mem.out_host != target)
    fail($sformatf("%0d misses at memory, %0d expected", u_mem.out_host, target));
  wait_cycles(8);
endtask

// Fills of some lines, which must then wait for a write-back entry
task automatic cap_release(input la_t lines[$]);
  foreach (lines[idx]) u_mem.fill_let_go[lines[idx]] = 1'b1;
  for (int unsigned waited = 0; waited < 100 && u_mem.fill_let_go.size() != 0; waited++)
    @(posedge clk);
  if (u_mem.fill_let_go.size() != 0) fail("fills not returned");
  wait_cycles(4);
  foreach (lines[idx]) if (!line_busy(lines[idx]))
    fail($sformatf("line %h answered with every write-back entry in flight", lines[idx]));
endtask

task automatic cap_check(input logic [PARTS-1:0] expected, input string what);
  wait_cycles(30);
  if (at_cap != expected) fail($sformatf("%s: at-cap bits %b, expected %b", what, at_cap, expected));
  if (cap_seen[4]) fail($sformatf("%s: partition 4 reached its cap", what));
endtask

task automatic test_at_cap_filled();
  la_t target [$];
  la_t other  [$];
  la_t held   [$];
  host_valid_pct     = 100;
  rsp_ready_pct      = 100;
  u_mem.rd_ready_pct = 100;
  u_mem.rd_delay_min = 2;
  u_mem.rd_delay_max = 4;
  cfg.part_mask[4] <= 16'h0002;
  cap_seen = '0;

  // Dirty victims for every later fill
  for (int unsigned index = 0; index < 8; index++) begin
    target.push_back(line_at(fresh_set(), LTAG_W'({$urandom, $urandom})));
    dirty_victim(set_of_line(target[$]), 3'd3);
    add_line(target[$], 1'b0, 3'd3, 1'b0);
  end
  for (int unsigned index = 0; index < 6; index++) begin
    other.push_back(line_at(fresh_set(), LTAG_W'({$urandom, $urandom})));
    dirty_victim(set_of_line(other[$]), 3'd4);
    add_line(other[$], 1'b0, 3'd4, 1'b0);
  end
  drain();
  cap_check('0, "idle");

  // Filled MSHRs alone
  hold_wbb(held);
  u_mem.hold_fills = 1'b1;
  cap_misses({other[0], other[1], other[2], target[0], target[1], target[2], target[3]}, 1'b1);
  cap_check('0, "misses at memory");
  cap_release({other[0], other[1], other[2], target[0], target[1], target[2]});
  cap_check('0, "three filled MSHRs in each partition");
  cap_release({target[3]});
  cap_check(8'b0000_1000, "four filled MSHRs of partition 3");
  u_mem.hold_fills = 1'b0;
  u_mem.hold_acks  = 1'b0;
  drain();
  cap_check('0, "fills issued");

  // Filled and held MSHRs together
  hold_wbb(held);
  u_mem.hold_fills = 1'b1;
  cap_misses({other[3], other[4], other[5], target[4], target[5]}, 1'b1);
  bw_vec.rd_hold[3] <= 1'b1;
  cap_misses({target[6], target[7]}, 1'b0);
  cap_check('0, "two held MSHRs of partition 3");
  cap_release({other[3], other[4], other[5], target[4]});
  cap_check('0, "one filled and two held MSHRs of partition 3");
  cap_release({target[5]});
  cap_check(8'b0000_1000, "two filled and two held MSHRs of partition 3");
  bw_vec.rd_hold[3] <= 1'b0;
  u_mem.hold_fills = 1'b0;
  u_mem.hold_acks  = 1'b0;
  drain();
  cap_check('0, "hold and fills released");
  sweep();
endtask

// ============================================================================
// Selection
// ============================================================================

task automatic run_test(input string name);
  case (name)
    "random":           test_random();
    "collide_line":     test_collide_line();
    "collide_set":      test_collide_set();
    "mshr_full":        test_mshr_full();
    "pend_full":        test_pend_full();
    "wbb_full":         test_wbb_full();
    "ecc_single":       test_ecc_single();
    "ecc_double":       test_ecc_double();
    "corr_race":        test_corr_race();
    "tagstate_dirty":   test_tagstate_dirty();
    "ecc_fixback":      test_ecc_fixback();
    "replay_rearm":     test_replay_rearm();
    "byp_one_fill":     test_byp_one_fill();
    "evict_twice":      test_evict_twice();
    "wbb_install_only": test_wbb_install_only();
    "superseded":       test_superseded();
    "ovl_reuse":        test_ovl_reuse();
    "poison_partial":   test_poison_partial();
    "mem_err":          test_mem_err();
    "latency":          test_latency();
    "model_lock":       test_model_lock();
    "wbb_merge":        test_wbb_merge();
    "walk_clean":       test_walk_clean();
    "walk_inval":       test_walk_inval();
    "walk_clean_inv":   test_walk_clean_inv();
    "walk_dirty_sets":  test_walk_dirty_sets();
    "walk_traffic":     test_walk_traffic();
    "walk_reset":       test_walk_reset();
    "walk_speed":       test_walk_speed();
    "walk_ecc":         test_walk_ecc();
    "walk_redirty":     test_walk_redirty();
    "fix_storm":        test_fix_storm();
    "wr_uncorr_flight": test_wr_uncorr_flight();
    "fill_locked":      test_fill_locked();
    "wb_rate":          test_wb_rate();
    "poison_tag_lost":  test_poison_tag_lost();
    "iso_send":         test_iso_send();
    "iso_writeback":    test_iso_writeback();
    "offer_wait":       test_offer_wait();
    "rd_hold":          test_rd_hold();
    "rd_exempt":        test_rd_exempt();
    "bw_low":           test_bw_low();
    "at_cap":           test_at_cap();
    "window_pass":      test_window_pass();
    "window_same_set":  test_window_same_set();
    "window_data":      test_window_data();
    "window_consec":    test_window_consec();
    "window_nomshr":    test_window_nomshr();
    "stash_share":      test_stash_share();
    "stash_fill_bound": test_stash_fill_bound();
    "wbb_claim":        test_wbb_claim();
    "at_cap_filled":    test_at_cap_filled();
    default:            $fatal(1, "unknown test %s", name);
  endcase
endtask
