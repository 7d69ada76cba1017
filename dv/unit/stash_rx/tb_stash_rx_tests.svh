// ============================================================================
// tb_stash_rx_tests.svh : stash receiver test sequences
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================

bit toggle_enable = 1'b0;
bit toggle_chans = 1'b0;

// Enable drops for a few cycles now and then, channels change now and then
initial begin
  forever begin
    @(negedge clk);
    if (toggle_enable && rst_n && $urandom_range(199) == 0) begin
      enable = 1'b0;
      repeat ($urandom_range(1, 20)) @(negedge clk);
      enable = 1'b1;
    end
    if (toggle_chans && $urandom_range(99) == 0) begin
      for (int chan = 0; chan < PORT_CHANNELS; chan++) chan_en[chan] = $urandom_range(9) != 0;
    end
  end
end

function automatic void send(stim_burst stim);
  drive_q.push_back(stim);
endfunction

function automatic void send_good(int unsigned length, int unsigned channel = 0);
  send(make_burst(length, length / 64, channel));
endfunction

task automatic check_reference();
  string        text = "123456789";
  byte unsigned check              [$];
  for (int idx = 0; idx < text.len(); idx++) check.push_back(text[idx]);
  if (~crc_bytes(32'hFFFF_FFFF, check) != 32'hCBF4_3926) fail("reference CRC check value");
endtask

function automatic void expect_count(string what, int unsigned seen, int unsigned least);
  if (seen < least)
    fail($sformatf("%s reached %0d times, expected at least %0d", what, seen, least));
endfunction

// ============================================================================
// Directed faults
// ============================================================================

task automatic test_directed();
  stim_burst stim;
  gap_pct      = 20;
  ready_pct    = 70;
  rd_pct       = 80;
  release_mode = REL_RANDOM;
  chan_en      = 8'b1011_1111;

  // Good bursts of every size class
  send_good(64);
  send_good(4096, 1);
  send_good(128, 2);
  send_good(192, 3);
  send_good(1984, 7);

  // Invalid length fields: the CRC covers up to 64 beats, and TLAST is never
  // early or late
  send(make_burst(0, 1, 0));
  send(make_burst(32, 1, 0));
  send(make_burst(100, 3, 0));
  send(make_burst(4160, 70, 1));
  send(make_burst(8128, 65, 1));
  send(make_burst(4097, 2, 1));
  send(make_burst(8191, 64, 2));

  // Reserved bits, each end of the field
  stim = make_burst(256, 4, 0);
  stim.hdr.rsvd = 16'h0001;
  send(stim);
  stim = make_burst(256, 4, 0);
  stim.hdr.rsvd = 16'h8000;
  send(stim);

  // Disabled channel, also with a late TLAST and a partial beat
  send(make_burst(128, 2, 6));
  send(make_burst(128, 3, 6));
  stim = make_burst(128, 2, 6);
  set_partial(stim, 1);
  send(stim);

  // Partial beats: first, last, and past the length of an overlong burst
  stim = make_burst(512, 8, 0);
  set_partial(stim, 0);
  send(stim);
  stim = make_burst(512, 8, 0);
  set_partial(stim, 7);
  send(stim);
  stim = make_burst(128, 5, 0);
  set_partial(stim, 4);
  send(stim);

  // Truncated, alone and behind a partial beat, and one beat of a 4 KiB burst
  send(make_burst(512, 3, 1));
  stim = make_burst(512, 3, 1);
  set_partial(stim, 1);
  send(stim);
  send(make_burst(4096, 1, 1));
  send(make_burst(4096, 63, 1));

  // Overlong, also with a CRC that would differ
  send(make_burst(128, 5, 2));
  send(make_burst(64, 2, 2));
  stim = make_burst(256, 9, 2);
  stim.hdr.crc ^= 32'h0000_0100;
  send(stim);

  // CRC: header value wrong, payload bit flipped, truncated with a wrong CRC
  stim = make_burst(256, 4, 3);
  stim.hdr.crc ^= 32'h8000_0000;
  send(stim);
  stim = make_burst(4096, 64, 3);
  stim.data[63][511] ^= 1'b1;
  send(stim);
  stim = make_burst(64, 1, 3);
  stim.data[0][0] ^= 1'b1;
  send(stim);
  stim = make_burst(512, 2, 3);
  stim.hdr.crc ^= 32'h1;
  send(stim);

  // Good bursts again, so the fault state does not leak
  send_good(64, 4);
  send_good(320, 5);
  wait_drained(50_000);

  // Channel 6 enabled after its bursts were refused
  @(negedge clk);
  chan_en = '1;
  send_good(128, 6);
  send_good(4096, 6);
  wait_drained(50_000);

  expect_count("header faults", n_faults.exists(DROP_HEADER) ? n_faults[DROP_HEADER] : 0, 12);
  expect_count("partial faults", n_faults.exists(DROP_PARTIAL) ? n_faults[DROP_PARTIAL] : 0, 4);
  expect_count("truncated faults", n_faults.exists(DROP_TRUNC) ? n_faults[DROP_TRUNC] : 0, 4);
  expect_count("overlong faults", n_faults.exists(DROP_OVERLONG) ? n_faults[DROP_OVERLONG] : 0, 3);
  expect_count("CRC faults", n_faults.exists(DROP_CRC) ? n_faults[DROP_CRC] : 0, 3);
endtask

// ============================================================================
// Random traffic
// ============================================================================

function automatic stim_burst random_burst();
  stim_burst   stim;
  int unsigned length;
  int unsigned beats;
  int unsigned declared;
  int unsigned pick = $urandom_range(99);
  if (pick < 70) begin
    declared = ($urandom_range(3) == 0) ? $urandom_range(1, 64) : $urandom_range(1, 6);
    length   = declared * 64;
  end else if (pick < 75) begin
    length   = 4096;
    declared = 64;
  end else begin
    length   = $urandom_range(8191);
    declared = (length % 64 == 0 && length >= 64 && length <= 4096) ? length / 64 : 0;
  end
  pick = $urandom_range(99);
  if (pick < 70 && declared != 0) beats = declared;
  else if (declared != 0) beats = $urandom_range(1, declared + 8);
  else beats = $urandom_range(1, 80);
  stim = make_burst(length, beats, $urandom_range(PORT_CHANNELS - 1));
  if ($urandom_range(99) < 4) stim.hdr.rsvd = 16'(1 << $urandom_range(15));
  if ($urandom_range(99) < 8) set_partial(stim, $urandom_range(beats - 1));
  if ($urandom_range(99) < 8) stim.hdr.crc ^= 32'(1 << $urandom_range(31));
  return stim;
endfunction

task automatic test_random();
  gap_pct       = 15;
  ready_pct     = 60;
  rd_pct        = 70;
  release_mode  = REL_RANDOM;
  toggle_enable = 1'b1;
  toggle_chans  = 1'b1;
  for (int idx = 0; idx < 500; idx++) begin
    send(random_burst());
    if (idx % 50 == 49) begin
      while (drive_q.size() > 8) @(posedge clk);
    end
  end
  while (drive_q.size() != 0 || driving) @(posedge clk);
  toggle_enable = 1'b0;
  toggle_chans  = 1'b0;
  @(negedge clk);
  enable = 1'b1;
  wait_drained(100_000);
  expect_count("bursts", n_bursts, 500);
endtask

// ============================================================================
// Throughput
// ============================================================================

// One-beat bursts every cycle: good, bad CRC and invalid header mixed
task automatic test_b2b_64();
  stim_burst stim;
  gap_pct      = 0;
  ready_pct    = 100;
  rd_pct       = 100;
  release_mode = REL_PROMPT;
  tput_check   = 1'b1;
  for (int idx = 0; idx < 3000; idx++) begin
    stim = make_burst(64, 1, $urandom_range(PORT_CHANNELS - 1));
    case ($urandom_range(
        9
    ))
      0: stim.hdr.crc ^= 32'h4;
      1: stim.hdr.length = 13'd96;
      default: ;
    endcase
    send(stim);
  end
  wait_drained(50_000);
  if (n_tput_lows != 0) fail($sformatf("TREADY low %0d times with 64-byte bursts", n_tput_lows));
endtask

task automatic test_b2b_4k();
  gap_pct      = 0;
  ready_pct    = 100;
  rd_pct       = 100;
  release_mode = REL_PROMPT;
  tput_check   = 1'b1;
  for (int idx = 0; idx < 40; idx++) send_good(4096, idx % PORT_CHANNELS);
  wait_drained(50_000);
  if (n_tput_lows != 0) fail($sformatf("TREADY low %0d times with 4 KiB bursts", n_tput_lows));
  expect_count("bursts", n_bursts, 40);
endtask

// ============================================================================
// Staging and descriptor FIFO full
// ============================================================================

task automatic test_full();
  stim_burst stim;
  gap_pct      = 5;
  ready_pct    = 50;
  rd_pct       = 90;
  release_mode = REL_SLOW;
  slow_period  = 8;

  // Staging fills; bursts that store nothing and beats past the length still
  // pass while it is full
  for (int idx = 0; idx < 40; idx++) begin
    case (idx % 4)
      0: send_good(4096, 1);
      1: send(make_burst(4096, 70, 2));
      2: begin
        stim = make_burst(1024, 30, 3);
        stim.hdr.rsvd = 16'h0400;
        send(stim);
      end
      default: send(random_burst());
    endcase
  end
  wait_drained(200_000);
  expect_count("staging full", n_full_stalls, 100);

  // Descriptor FIFO full: one-beat bursts, descriptors taken rarely
  ready_pct    = 3;
  release_mode = REL_PROMPT;
  for (int idx = 0; idx < 200; idx++) send_good(64, idx % PORT_CHANNELS);
  wait_drained(50_000);
  expect_count("descriptor FIFO full", n_desc_stalls, 100);
endtask

// ============================================================================
// Beat count saturation
// ============================================================================

task automatic test_saturate();
  stim_burst stim;
  gap_pct      = 0;
  ready_pct    = 100;
  rd_pct       = 100;
  release_mode = REL_PROMPT;
  send(make_burst(4096, 65_534, 0));
  send(make_burst(4096, 65_535, 1));
  send(make_burst(4096, 65_536, 2));
  stim = make_burst(100, 65_600, 3);
  set_partial(stim, 65_599);
  send(stim);
  send_good(4096, 4);
  wait_drained(300_000);
endtask

// ============================================================================
// Reset in traffic
// ============================================================================

task automatic test_reset();
  gap_pct      = 10;
  ready_pct    = 70;
  rd_pct       = 80;
  release_mode = REL_RANDOM;
  for (int round = 0; round < 12; round++) begin
    for (int idx = 0; idx < 25; idx++) send(random_burst());
    wait_cycles($urandom_range(20, 600));
    // Enable stays high through some resets, so the receiver's own gate shows.
    // Reset is asserted at the rising edge, because the stand-ins read it at
    // the falling edge.
    rst_n  <= 1'b0;
    enable <= $urandom_range(1);
    drive_q.delete();
    wait_cycles($urandom_range(1, 4));
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    enable = 1'b1;
  end
  for (int idx = 0; idx < 40; idx++) send(random_burst());
  wait_drained(100_000);
  expect_count("bursts", n_bursts, 100);
endtask
