// ============================================================================
// tb_track_tests.svh : sequence tracker random and directed tests
// ============================================================================

// ============================================================================
// Streams of the random test
// ============================================================================

logic [31:0] stream_next[PORT_CHANNELS];
logic [31:0] stream_held[PORT_CHANNELS][$];
logic [31:0] stream_sent[PORT_CHANNELS][$];
int unsigned idle_pct;
int unsigned focus = PORT_CHANNELS;

localparam int unsigned HELD_MAX = 4;
localparam int unsigned SENT_MAX = 100;

function automatic int unsigned roll(input int unsigned top);
  return $urandom_range(top);
endfunction

function automatic logic [31:0] random_start();
  int unsigned choice;
  choice = roll(2);
  case (choice)
    0:       return 32'hFFFF_FFFF - 32'($urandom_range(150));
    1:       return $urandom;
    default: return 32'($urandom_range(1000));
  endcase
endfunction

// The receiver's faults, and now and then any other drop reason
function automatic hly_drop_e random_fault();
  if (roll(9) == 0) return hly_drop_e'($urandom_range(int'(DROP_LATE), int'(DROP_FULL)));
  return hly_drop_e'($urandom_range(int'(DROP_HEADER), int'(DROP_CRC)));
endfunction

function automatic int unsigned enabled_count();
  int unsigned count;
  count = 0;
  for (int unsigned c = 0; c < PORT_CHANNELS; c++) count += int'(chan[c].en);
  return count;
endfunction

task automatic stream_reset(input int unsigned c);
  stream_next[c] = model_e[c];
  stream_held[c].delete();
  stream_sent[c].delete();
endtask

// The first two bursts after an enable or resync, second one first
task automatic first_two_swapped(input int unsigned c);
  logic [31:0] start;
  start = model_e[c];
  send(c, start + 1);
  send(c, start);
  if (last_res[c].cls == CLASS_GOOD && model_e[c] == start + 2) kind_count[K_FIRST_SWAP]++;
  stream_next[c] = start + 2;
endtask

// A sequence aimed at one case of the rules from the model's state
function automatic logic [31:0] targeted(input int unsigned c);
  int unsigned        choice;
  logic        [31:0] base;
  int unsigned        slots  [$];
  base   = model_e[c];
  choice = roll(6);
  case (choice)
    0: begin
      for (int unsigned idx = 0; idx < WINDOW; idx++) if (model_map[c][idx]) slots.push_back(idx);
      if (slots.size() != 0) return base + slots[$urandom_range(slots.size()-1)];
    end
    1: begin
      for (int unsigned idx = 0; idx < WINDOW; idx++) if (model_hist[c][idx]) slots.push_back(idx);
      if (slots.size() != 0) return base - WINDOW + slots[$urandom_range(slots.size()-1)];
    end
    2: begin
      for (int unsigned idx = 0; idx < WINDOW; idx++) if (!model_hist[c][idx]) slots.push_back(idx);
      if (slots.size() != 0) return base - WINDOW + slots[$urandom_range(slots.size()-1)];
    end
    3: begin
      for (int unsigned idx = 1; idx < WINDOW; idx++) if (!model_map[c][idx]) slots.push_back(idx);
      if (slots.size() != 0) return base + slots[$urandom_range(slots.size()-1)];
    end
    4: begin
      choice = roll(5);
      case (choice)
        0:       return base + 64;
        1:       return base + 32'($urandom_range(65, 66));
        2:       return base + 32'($urandom_range(126, 129));
        3:       return base + 32'($urandom_range(190, 193));
        default: return base + 32'($urandom_range(64, 5000));
      endcase
    end
    5: begin
      choice = roll(5);
      case (choice)
        0:       return base + HALF - 1;
        1:       return base + HALF;
        2:       return base + HALF + 1;
        3:       return base + HIST_BASE - 1;
        4:       return base + HIST_BASE;
        default: return base + HALF + $urandom_range(32'h7FFF_FFBF);
      endcase
    end
    default: return $urandom;
  endcase
  return base;
endfunction

// One burst of channel c's stream
task automatic stream_step(input int unsigned c);
  int unsigned        pick;
  int unsigned        slot;
  bit                 released;
  logic        [31:0] seq;
  logic        [31:0] behind;
  hly_drop_e          fault;
  pick     = $urandom_range(99);
  fault    = DROP_NONE;
  released = 1'b0;
  if (pick < 50) begin
    seq = stream_next[c]++;
  end else if (pick < 58 && stream_held[c].size() < HELD_MAX) begin
    stream_held[c].push_back(stream_next[c]++);
    seq = stream_next[c]++;
  end else if (pick < 68 && stream_held[c].size() != 0) begin
    slot = $urandom_range(stream_held[c].size() - 1);
    seq  = stream_held[c][slot];
    stream_held[c].delete(slot);
    released = 1'b1;
  end else if (pick < 74 && stream_sent[c].size() != 0) begin
    seq = stream_sent[c][$urandom_range(stream_sent[c].size()-1)];
  end else if (pick < 78) begin
    stream_next[c] += 32'($urandom_range(1, 5));
    seq = stream_next[c]++;
  end else if (pick < 80) begin
    stream_next[c] += 32'($urandom_range(64, 400));
    seq = stream_next[c]++;
  end else if (pick < 92) begin
    seq = targeted(c);
  end else begin
    fault = random_fault();
    seq   = $urandom_range(1) != 0 ? stream_next[c] : $urandom;
  end

  send(c, seq, fault);

  if (released && last_res[c].cls == CLASS_LATE) kind_count[K_LOST_LATE]++;
  if (fault == DROP_NONE) begin
    stream_sent[c].push_back(seq);
    if (stream_sent[c].size() > SENT_MAX) void'(stream_sent[c].pop_front());
  end
  // After a gap the sender either goes on past it or fills in behind it
  behind = stream_next[c] - model_e[c];
  if (behind[31] || (last_res[c].cls == CLASS_GAP && $urandom_range(1) != 0)) begin
    stream_next[c] = model_e[c];
  end
endtask

// One burst on a random channel, corrupt when the channel is disabled
task automatic random_burst(input int unsigned avoid = PORT_CHANNELS);
  int unsigned c;
  int unsigned tries;
  bit          skip;
  tries = 0;
  do begin
    c     = (focus < PORT_CHANNELS && roll(3) != 0) ? focus : roll(PORT_CHANNELS - 1);
    skip  = (c == avoid) || (!chan[c].en && roll(9) != 0);
    tries = tries + 1;
  end while (skip && tries < 32);
  if (c == avoid) begin
    tick();
  end else if (!chan[c].en && roll(4) == 0) begin
    send(c, model_e[c] + 32'(roll(WINDOW + 8)) - 4);
  end else if (!chan[c].en) begin
    send(c, $urandom, random_fault());
  end else begin
    stream_step(c);
  end
  if (idle_pct != 0 && $urandom_range(99) < idle_pct) idle($urandom_range(1, 4));
endtask

// A resync that meets requests of its channel in flight, sent up to
// space cycles before the pulse; they stay far older than the new start.
// With via_enable the channel is disabled and enabled again instead.
task automatic resync_in_flight(input int unsigned c, input int unsigned count,
                                input int unsigned space, input bit hold = 1'b0,
                                input bit via_enable = 1'b0);
  logic [31:0] start;
  logic [31:0] base;
  int unsigned choice;
  settle_channel(c);
  base  = model_e[c];
  start = base + 32'h4000_0000 + 32'(roll(1000));
  start_write(c, start);
  tick();
  if (hold) begin
    drain();
    ready_pct = 0;
  end
  for (int unsigned idx = 0; idx < count; idx++) begin
    choice = roll(4);
    case (choice)
      0:       send(c, model_e[c]);
      1:       send(c, model_e[c] + 32'(roll(WINDOW - 1)));
      2:       send(c, model_e[c] + 32'(roll(200)));
      3:       send(c, model_e[c] - 32'(roll(WINDOW)));
      default: send(c, model_e[c], random_fault());
    endcase
  end
  repeat (space) tick();
  if (via_enable) begin
    chan[c].en = 1'b0;
    kind_count[K_DISABLE]++;
    tick();
    chan[c].en = 1'b1;
    kind_count[K_ENABLE]++;
  end else begin
    chan[c].resync = 1'b1;
    kind_count[K_RESYNC]++;
  end
  if (hold) begin
    idle(4);
    ready_pct = 100;
  end else begin
    random_burst(c);
  end
  settle_channel(c);
  stream_reset(c);
endtask

// Other channels keep sending while channel c empties
task automatic settle_channel(input int unsigned c);
  while (outstanding[c] != 0) random_burst(c);
endtask

task automatic random_config();
  int unsigned choice;
  int unsigned c;
  c = $urandom_range(PORT_CHANNELS - 1);
  choice = roll(4);
  case (choice)
    0: begin
      settle_channel(c);
      if (!chan[c].en) chan_enable(c, random_start(), 1'b1);
      else chan_resync(c, random_start(), 1'b1);
      random_burst(c);
      stream_reset(c);
      if ($urandom_range(1) != 0) first_two_swapped(c);
    end
    1: begin
      if (chan[c].en && enabled_count() > 2) begin
        settle_channel(c);
        chan_disable(c, 1'b1);
        random_burst(c);
        if ($urandom_range(2) == 0) begin
          chan_enable(c, random_start(), 1'b1);
          random_burst(c);
          stream_reset(c);
        end
      end
    end
    2: begin
      if (chan[c].en) begin
        settle_channel(c);
        chan_resync(c, random_start(), 1'b1);
        random_burst(c);
        stream_reset(c);
        if ($urandom_range(1) != 0) first_two_swapped(c);
      end else begin
        settle_channel(c);
        chan_resync(c, random_start(), 1'b1);
        random_burst(c);
      end
    end
    3: begin
      if (chan[c].en) resync_in_flight(c, roll(3) + 1, roll(2), 1'b0, roll(1) != 0);
    end
    default: begin
      if (cycle - last_cfg[c] > 4) start_write(c, $urandom);
    end
  endcase
endtask

task automatic check_coverage();
  int unsigned needed[$];
  for (int unsigned cls = 0; cls < CLASSES; cls++) begin
    if (class_count[cls] == 0) fail($sformatf("class %0d never seen", cls));
  end
  for (int unsigned drop = 0; drop <= int'(DROP_DUP); drop++) begin
    if (drop_count[drop] == 0) fail($sformatf("drop reason %0d never seen", drop));
  end
  needed = '{
      K_RESYNC_IN_FLIGHT,
      K_DISABLE_IN_FLIGHT,
      K_GOOD_AHEAD,
      K_DUP_MAP,
      K_DUP_HIST,
      K_LATE_HIST,
      K_LATE_OLD,
      K_GAP_SHORT,
      K_GAP_FAR,
      K_GAP_ADVANCE,
      K_WRAP,
      K_FIRST_SWAP,
      K_ENABLE,
      K_DISABLE,
      K_RESYNC,
      K_STALL,
      K_BACK_TO_BACK,
      K_LOST_LATE
  };
  foreach (needed[idx]) begin
    if (kind_count[needed[idx]] == 0) fail($sformatf("case %0d never seen", needed[idx]));
  end
endtask

task automatic report();
  $display("results: %0d requests, %0d results, %0d cycles", accepted, retired, cycle);
  $display("classes: good %0d gap %0d late %0d duplicate %0d corrupt %0d", class_count[0],
           class_count[1], class_count[2], class_count[3], class_count[4]);
  $display("drops: none %0d header %0d partial %0d truncated %0d overlong %0d crc %0d",
           drop_count[0], drop_count[1], drop_count[2], drop_count[3], drop_count[4],
           drop_count[5]);
  $display("drops: late %0d duplicate %0d other %0d", drop_count[6], drop_count[7],
           drop_count[8] + drop_count[9] + drop_count[10]);
  $display("cases: good next %0d ahead %0d, duplicate map %0d history %0d", kind_count[K_GOOD_NEXT],
           kind_count[K_GOOD_AHEAD], kind_count[K_DUP_MAP], kind_count[K_DUP_HIST]);
  $display("cases: late history %0d older %0d half %0d lost then late %0d", kind_count[K_LATE_HIST],
           kind_count[K_LATE_OLD], kind_count[K_LATE_HALF], kind_count[K_LOST_LATE]);
  $display("cases: gap short %0d far %0d advancing %0d largest %0d, wraps %0d",
           kind_count[K_GAP_SHORT], kind_count[K_GAP_FAR], kind_count[K_GAP_ADVANCE],
           kind_count[K_GAP_MAX], kind_count[K_WRAP]);
  $display("cases: enable %0d disable %0d resync %0d start writes %0d first two swapped %0d",
           kind_count[K_ENABLE], kind_count[K_DISABLE], kind_count[K_RESYNC],
           kind_count[K_START_WRITE], kind_count[K_FIRST_SWAP]);
  $display("cases: output stalls %0d requests two cycles apart %0d", kind_count[K_STALL],
           kind_count[K_BACK_TO_BACK]);
  $display("cases: resync with requests in flight %0d, requests classified after it %0d",
           kind_count[K_RESYNC_IN_FLIGHT], kind_count[K_SWITCHED]);
  $display("cases: disable with requests in flight %0d", kind_count[K_DISABLE_IN_FLIGHT]);
endtask

// ============================================================================
// Random test
// ============================================================================

task automatic run_random();
  int unsigned choice;
  int unsigned bursts;
  if (!$value$plusargs("BURSTS=%d", bursts)) bursts = 100000;
  idle_pct = 0;

  // Start with most channels enabled, one close to the wrap
  chan_enable(0, 32'hFFFF_FFFF - 32'($urandom_range(40)));
  chan_enable(1, random_start());
  for (int unsigned c = 2; c < PORT_CHANNELS; c++) begin
    if ($urandom_range(99) < 60) chan_enable(c, random_start());
  end
  for (int unsigned c = 0; c < PORT_CHANNELS; c++) stream_reset(c);

  check_rate(64, 1'b0);
  check_rate(64, 1'b1);

  for (int unsigned step = 0; step < bursts; step++) begin
    if (step % 1000 == 0) begin
      choice = roll(3);
      case (choice)
        0:       idle_pct = 0;
        1:       idle_pct = 0;
        2:       idle_pct = 10;
        default: idle_pct = 50;
      endcase
      focus  = (roll(1) != 0) ? roll(PORT_CHANNELS - 1) : PORT_CHANNELS;
      choice = roll(3);
      case (choice)
        0:       ready_pct = 100;
        1:       ready_pct = 90;
        2:       ready_pct = 60;
        default: ready_pct = 25;
      endcase
    end
    if ($urandom_range(999) < 8) random_config();
    else random_burst();
  end

  check_rate(64, 1'b0);
  check_rate(64, 1'b1);
  drain();
  check_coverage();
endtask

// ============================================================================
// Directed test
// ============================================================================

task automatic run_directed();
  ready_pct = 100;
  idle_pct  = 0;
  for (int unsigned c = 0; c < PORT_CHANNELS; c++) stream_reset(c);

  // In order, then the history edge
  chan_enable(0, 100);
  for (int unsigned idx = 0; idx < 70; idx++) begin
    send(0, 100 + idx);
    expect_res(0, CLASS_GOOD, 0, 101 + idx);
  end
  send(0, 106);
  expect_res(0, CLASS_DUP, 0, 170);
  send(0, 105);
  expect_res(0, CLASS_LATE, 0, 170);

  // First two swapped, duplicates in map and history, one lost then late twice
  chan_enable(1, 5);
  send(1, 6);
  expect_res(1, CLASS_GOOD, 0, 5);
  send(1, 5);
  expect_res(1, CLASS_GOOD, 0, 7);
  send(1, 9);
  expect_res(1, CLASS_GOOD, 0, 7);
  send(1, 9);
  expect_res(1, CLASS_DUP, 0, 7);
  send(1, 7);
  expect_res(1, CLASS_GOOD, 0, 8);
  send(1, 8);
  expect_res(1, CLASS_GOOD, 0, 10);
  send(1, 8);
  expect_res(1, CLASS_DUP, 0, 10);
  send(1, 5);
  expect_res(1, CLASS_DUP, 0, 10);
  send(1, 74);
  expect_res(1, CLASS_GAP, 1, 11);
  send(1, 10);
  expect_res(1, CLASS_LATE, 0, 11);
  send(1, 10);
  expect_res(1, CLASS_LATE, 0, 11);
  kind_count[K_LOST_LATE]++;

  // Gap over marked map bits
  chan_enable(2, 0);
  send(2, 1);
  send(2, 2);
  send(2, 5);
  expect_res(2, CLASS_GOOD, 0, 0);
  send(2, 70);
  expect_res(2, CLASS_GAP, 4, 7);
  send(2, 0);
  expect_res(2, CLASS_LATE, 0, 7);
  send(2, 1);
  expect_res(2, CLASS_DUP, 0, 7);
  send(2, 7);
  expect_res(2, CLASS_GOOD, 0, 8);

  // Gap landing on received bursts
  chan_enable(3, 0);
  send(3, 10);
  send(3, 11);
  send(3, 73);
  expect_res(3, CLASS_GAP, 10, 12);

  // Shift by 64 moves the map into the history
  chan_enable(4, 0);
  send(4, 1);
  send(4, 3);
  send(4, 127);
  expect_res(4, CLASS_GAP, 62, 64);
  send(4, 1);
  expect_res(4, CLASS_DUP, 0, 64);
  send(4, 3);
  expect_res(4, CLASS_DUP, 0, 64);
  send(4, 2);
  expect_res(4, CLASS_LATE, 0, 64);

  // Shift by 128 clears both
  chan_resync(4, 1000);
  send(4, 1001);
  send(4, 1191);
  expect_res(4, CLASS_GAP, 127, 1128);
  send(4, 1001);
  expect_res(4, CLASS_LATE, 0, 1128);
  send(4, 1127);
  expect_res(4, CLASS_LATE, 0, 1128);

  // Distances at half the sequence range
  chan_enable(5, 32'h0000_1000);
  send(5, 32'h8000_0FFF);
  expect_res(5, CLASS_GAP, 32'h7FFF_FFC0, 32'h8000_0FC0);
  send(5, 32'h0000_0FC0);
  expect_res(5, CLASS_LATE, 0, 32'h8000_0FC0);
  send(5, 32'h0000_0FC1);
  expect_res(5, CLASS_LATE, 0, 32'h8000_0FC0);
  send(5, 32'h8000_0F7F);
  expect_res(5, CLASS_LATE, 0, 32'h8000_0FC0);
  send(5, 32'h8000_0F80);
  expect_res(5, CLASS_LATE, 0, 32'h8000_0FC0);
  send(5, 32'h8000_0FFF);
  expect_res(5, CLASS_DUP, 0, 32'h8000_0FC0);
  send(5, 32'h0000_0FBF);
  expect_res(5, CLASS_GAP, 32'h7FFF_FFBF, 32'h0000_0F80);

  // Sequence wrap
  chan_enable(6, 32'hFFFF_FFFE);
  send(6, 32'hFFFF_FFFE);
  send(6, 32'hFFFF_FFFF);
  send(6, 0);
  send(6, 1);
  expect_res(6, CLASS_GOOD, 0, 2);
  send(6, 32'hFFFF_FFFF);
  expect_res(6, CLASS_DUP, 0, 2);
  send(6, 3);
  send(6, 2);
  expect_res(6, CLASS_GOOD, 0, 4);
  chan_resync(6, 32'hFFFF_FFF0);
  send(6, 32'h0000_0030);
  expect_res(6, CLASS_GAP, 1, 32'hFFFF_FFF1);
  send(6, 32'hFFFF_FFF0);
  expect_res(6, CLASS_LATE, 0, 32'hFFFF_FFF1);

  // Resync clears map and history, first two swapped
  chan_resync(0, 150);
  send(0, 151);
  expect_res(0, CLASS_GOOD, 0, 150);
  send(0, 149);
  expect_res(0, CLASS_LATE, 0, 150);
  send(0, 150);
  expect_res(0, CLASS_GOOD, 0, 152);

  // Disabled channel, re-enable, one-cycle disable
  chan_disable(2);
  send(2, 8, DROP_HEADER);
  expect_res(2, CLASS_CORRUPT, 0, 8);
  chan_enable(2, 500);
  send(2, 500);
  expect_res(2, CLASS_GOOD, 0, 501);
  wait_channel(2);
  chan[2].start_seq = 700;
  tick();
  chan[2].en = 1'b0;
  tick();
  chan[2].en = 1'b1;
  tick();
  send(2, 701);
  send(2, 700);
  expect_res(2, CLASS_GOOD, 0, 702);

  // A disabled channel classifies against its held state
  chan_disable(2);
  send(2, 701);
  expect_res(2, CLASS_DUP, 0, 702);
  send(2, 703);
  expect_res(2, CLASS_GOOD, 0, 702);
  send(2, 702);
  expect_res(2, CLASS_GOOD, 0, 704);

  // Enable and resync in one write, resync of a disabled channel
  chan_disable(2);
  chan[2].start_seq = 32'h0000_0900;
  tick();
  chan[2].en     = 1'b1;
  chan[2].resync = 1'b1;
  tick();
  send(2, 32'h0000_0901);
  send(2, 32'h0000_0900);
  expect_res(2, CLASS_GOOD, 0, 32'h0000_0902);
  chan_disable(2);
  chan_resync(2, 32'h0000_0A00);
  send(2, 32'h0000_0A00, DROP_HEADER);
  expect_res(2, CLASS_CORRUPT, 0, 32'h0000_0A00);
  chan_enable(2, 32'h0000_0B00);
  send(2, 32'h0000_0B00);
  expect_res(2, CLASS_GOOD, 0, 32'h0000_0B01);

  // Corrupt requests change nothing
  for (int unsigned fault = int'(DROP_HEADER); fault <= int'(DROP_CRC); fault++) begin
    send(3, model_e[3], hly_drop_e'(fault));
    expect_res(3, CLASS_CORRUPT, 0, 12);
  end
  send(3, 1000, DROP_CRC);
  send(3, 11, DROP_TRUNC);
  send(3, 13, DROP_PARTIAL);
  send(3, 13);
  expect_res(3, CLASS_GOOD, 0, 12);
  send(3, 11);
  expect_res(3, CLASS_DUP, 0, 12);
  send(3, 12);
  expect_res(3, CLASS_GOOD, 0, 14);

  // Start sequence writes while enabled leave E alone
  start_write(3, 32'hDEAD_0000);
  idle(6);
  send(3, 14);
  expect_res(3, CLASS_GOOD, 0, 15);

  // Full map: advance by 64 after the missing first burst
  chan_resync(3, 1000);
  for (int unsigned idx = 1; idx < WINDOW; idx++) send(3, 1000 + idx);
  expect_res(3, CLASS_GOOD, 0, 1000);
  send(3, 1000);
  expect_res(3, CLASS_GOOD, 0, 1064);
  send(3, 1000);
  expect_res(3, CLASS_DUP, 0, 1064);
  send(3, 1063);
  expect_res(3, CLASS_DUP, 0, 1064);

  // Gap by one with a full map moves E past the gap burst
  chan_resync(3, 2000);
  for (int unsigned idx = WINDOW - 1; idx > 0; idx--) send(3, 2000 + idx);
  send(3, 2064);
  expect_res(3, CLASS_GAP, 1, 2065);
  send(3, 2000);
  expect_res(3, CLASS_LATE, 0, 2065);
  send(3, 2064);
  expect_res(3, CLASS_DUP, 0, 2065);

  // Gap landing on a long run of received bursts
  chan_resync(3, 3000);
  for (int unsigned idx = 10; idx < WINDOW; idx++) send(3, 3000 + idx);
  send(3, 3073);
  expect_res(3, CLASS_GAP, 10, 3064);
  for (int unsigned idx = 64; idx < 73; idx++) send(3, 3000 + idx);
  expect_res(3, CLASS_GOOD, 0, 3074);

  // Resync with requests of the channel in flight
  for (int unsigned space = 0; space < 3; space++) begin
    for (int unsigned count = 1; count <= 3; count++) begin
      resync_in_flight(5, count, space);
      send(5, model_e[5] + 1);
      send(5, model_e[5]);
    end
  end
  resync_in_flight(5, 1, 0, 1'b1);
  send(5, model_e[5]);
  expect_res(5, CLASS_GOOD, 0);

  // Disable and enable again with requests of the channel in flight
  for (int unsigned space = 0; space < 3; space++) begin
    resync_in_flight(5, 3, space, 1'b0, 1'b1);
    send(5, model_e[5]);
  end

  // Full rate, one channel and all
  check_rate(128, 1'b0);
  check_rate(128, 1'b1);

  // Swapped pairs at full rate
  for (int unsigned idx = 0; idx < 40; idx++) begin
    send(7, model_e[7] + 1, DROP_HEADER);
  end
  chan_enable(7, 32'hFFFF_FF00);
  for (int unsigned idx = 0; idx < 200; idx++) begin
    logic [31:0] base;
    base = model_e[7];
    send(7, base + 1);
    send(7, base);
    expect_res(7, CLASS_GOOD, 0, base + 2);
  end

  // Output held low, then backpressure under full-rate input
  drain();
  ready_pct = 0;
  repeat (2) tick();
  send(1, 11);
  idle(20);
  ready_pct = 20;
  for (int unsigned idx = 0; idx < 300; idx++) begin
    int unsigned c;
    c = idx % 4;
    if (idx % 7 == 3) send(c, model_e[c] - 1);
    else send(c, model_e[c] + int'(idx % 5 == 0));
  end
  drain();

  // Reset with a result waiting: nothing comes out, every E reads 0
  ready_pct = 0;
  repeat (2) tick();
  send(0, model_e[0]);
  idle(3);
  reset_dut();
  ready_pct = 100;
  idle(10);
  chan_enable(0, 32'h0000_0040);
  send(0, 32'h0000_0041);
  send(0, 32'h0000_0040);
  expect_res(0, CLASS_GOOD, 0, 32'h0000_0042);
endtask
