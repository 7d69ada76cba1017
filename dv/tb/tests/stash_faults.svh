// ============================================================================
// stash_faults.svh : every fault, class and drop reason of the stash port
// ============================================================================

// Channels: 0 and 1 to ring 0, 2 to ring 1, 3 to no ring, 4 to ring 2 with no
// window, 5 disabled, 6 to ring 3 whose window is not in ring mode, 7 to
// ring 4 (drop-newest, 1 MiB)
localparam logic [19:0] SF_RING2_MB = 20'h030;
localparam logic [19:0] SF_RING3_MB = 20'h031;
localparam logic [19:0] SF_RING4_MB = 20'h032;
localparam int SF_WIN_RING3 = 4;
localparam int SF_WIN_RING4 = 5;

logic [31:0] sf_seq[PORT_CHANNELS];

function automatic hly_stash_burst sf_next(int channel, int bytes);
  hly_stash_burst burst;
  burst = st_burst(channel, sf_seq[channel], bytes);
  sf_seq[channel]++;
  return burst;
endfunction

// Send bursts, wait until their records are out, then compare the error log
// and its cause bit
task automatic sf_case(string what, hly_stash_burst bursts[$], bit check_log, int cause);
  logic [31:0] causes;
  int first;
  first = hly_model_stash_count();
  st_errlog_clear();
  foreach (bursts[i]) st_send(bursts[i]);
  st_wait_quiet(100_000, what);
  if (check_log) begin
    st_check_errlog(what);
    if (cause >= 0) begin
      reg_read(16'h020, causes);
      if (!causes[cause])
        tb_fail($sformatf("%s: INT_CAUSE 0x%08h lacks bit %0d", what, causes, cause));
    end
  end
  $display("%s: bursts %0d to %0d, %s", what, first, hly_model_stash_count() - 1, st_summary(
           first, hly_model_stash_count() - 1));
endtask

task automatic test_stash_faults();
  hly_stash_burst bursts[$];
  hly_stash_burst burst;
  hly_stash_burst twin;
  int seen_class[5];
  int seen_reason[11];
  int last;
  bit short_run;

  // A short run leaves out the drop-newest ring filled to 1 MiB
  short_run = $test$plusargs("SHORT");
  st_setup(1'b0);
  dt_set_window(SF_WIN_RING3, win_ctrl(1'b1, 0, 1'b0, ST_RING_PART, 1'b0, 1'b0) | (32'd3 << 8),
                SF_RING3_MB, SF_RING3_MB, SF_RING3_MB + ST_REMAP_OFFSET);
  dt_set_window(SF_WIN_RING4, st_ring_win_ctrl(4, 1'b0, ST_RING_PART), SF_RING4_MB, SF_RING4_MB,
                SF_RING4_MB + ST_REMAP_OFFSET);
  commit_windows(10_000);
  st_ring(0, ST_RING0_MB, 1, 0, 8'b0000_0011);
  st_ring(1, ST_RING1_MB, 2, 0, 8'b0000_0100);
  st_ring(2, SF_RING2_MB, 1, 0, 8'b0001_0000);
  st_ring(3, SF_RING3_MB, 1, 0, 8'b0100_0000);
  st_ring(4, SF_RING4_MB, 1, 2, 8'b1000_0000);
  for (int c = 0; c < PORT_CHANNELS; c++) begin
    sf_seq[c] = 32'(c) * 32'h0100_0000 + 32'h10;
    if (c != 5) st_channel(c, sf_seq[c], 1'b1);
  end
  u_stash.set_bubbles(10);

  // Good bursts, then every burst fault with its error log
  bursts = {sf_next(0, 4096), sf_next(1, 64), sf_next(2, 1024)};
  sf_case("good", bursts, 1'b1, -1);
  begin
    stash_fault_e faults[5] = '{
        STASH_TRUNC,
        STASH_OVERLONG,
        STASH_PARTIAL,
        STASH_CRC,
        STASH_RESERVED
    };
    int causes[5] = '{ERR_STASH_PROTO, ERR_STASH_PROTO, ERR_STASH_PROTO, -1, -1};
    foreach (faults[f]) begin
      for (int size = 0; size < 2; size++) begin
        burst = st_burst(0, sf_seq[0], size == 0 ? 64 * pick(2, 8) : 4096);
        add_stash_fault(burst, faults[f]);
        bursts = {burst, sf_next(0, 128)};
        sf_case($sformatf("%s size %0d", faults[f].name(), size), bursts, 1'b1, causes[f]);
      end
    end
  end
  for (int kind = 0; kind < 3; kind++) begin
    burst = st_burst(1, sf_seq[1], 64 * pick(1, 8));
    add_stash_fault(burst, STASH_BAD_LENGTH);
    bursts = {burst};
    sf_case("bad length", bursts, 1'b1, -1);
  end
  bursts = {st_burst(5, sf_seq[5], 256)};
  sf_case("disabled channel", bursts, 1'b1, -1);

  // Discarded beats and invalid headers still have their TKEEP checked
  burst = st_burst(0, sf_seq[0], 256);
  add_stash_fault(burst, STASH_OVERLONG);
  burst.keep[burst.keep.size()-1][pick(0, 63)] = 1'b0;
  bursts = {burst};
  sf_case("partial beat past the length", bursts, 1'b1, ERR_STASH_PROTO);
  burst = st_burst(5, sf_seq[5], 256);
  burst.keep[1] = '0;
  bursts = {burst};
  sf_case("partial beat of a disabled channel", bursts, 1'b1, ERR_STASH_PROTO);
  burst = st_burst(1, sf_seq[1], 4096);
  for (int extra = 0; extra < 6; extra++) begin
    burst.data.push_back({16{$urandom}});
    burst.keep.push_back('1);
  end
  burst.length = 13'd4160;
  bursts = {burst};
  sf_case("invalid length with 70 beats", bursts, 1'b1, -1);

  // Tracker classes on channel 1: duplicate, reorder, gap, late
  burst  = sf_next(1, 192);
  twin   = burst.copy();
  bursts = {burst, twin};
  sf_case("duplicate back to back", bursts, 1'b1, -1);
  burst  = sf_next(1, 64);
  twin   = sf_next(1, 64);
  bursts = {twin, burst};
  sf_case("reordered pair", bursts, 1'b1, -1);
  begin
    hly_stash_burst skipped;
    skipped = sf_next(1, 64);
    sf_seq[1] += 99;
    bursts = {sf_next(1, 512)};
    sf_case("gap of 100", bursts, 1'b1, -1);
    bursts = {skipped, st_burst(1, sf_seq[1] - 1000, 64), st_burst(1, sf_seq[1] - 1, 64)};
    sf_case("late after the gap and duplicate in history", bursts, 1'b1, -1);
  end
  bursts = {st_burst(1, sf_seq[1] + 32'h8000_0000, 64)};
  sf_case("half the sequence space ahead", bursts, 1'b1, -1);

  // Drops at the ring decision
  bursts = {sf_next(3, 256), sf_next(3, 64)};
  sf_case("no ring", bursts, 1'b1, -1);
  bursts = {sf_next(4, 256), sf_next(4, 64)};
  sf_case("no window", bursts, 1'b1, ERR_STASH_NOWIN);
  bursts = {sf_next(6, 128)};
  sf_case("window not in ring mode", bursts, 1'b1, ERR_STASH_NOWIN);
  if (!short_run) begin
    bursts = {};
    for (int i = 0; i < 258; i++) bursts.push_back(sf_next(7, 4096));
    u_stash.set_bubbles(0);
    sf_case("drop-newest ring full", bursts, 1'b1, -1);
  end

  // Everything read back
  last = hly_model_stash_count() - 1;
  st_check_records(0, last, "faults");
  st_check_ring(0, 0, int'(hly_model_stash_ring(0, RING_FILL)), "faults");
  st_check_ring(1, 0, int'(hly_model_stash_ring(1, RING_FILL)), "faults");
  st_check_regs("faults");
  for (int index = 0; index <= last; index++) begin
    seen_class[hly_model_stash_field(index, FIELD_CLASS)]++;
    seen_reason[hly_model_stash_field(index, FIELD_REASON)]++;
  end
  foreach (seen_class[k])
    if (seen_class[k] == 0) tb_fail($sformatf("faults: no burst of class %0d", k));
  foreach (seen_reason[k])
    if (seen_reason[k] == 0 && !(short_run && k == int'(DROP_FULL)))
      tb_fail($sformatf("faults: no burst dropped for reason %0d", k));
  $display("faults: %s", st_summary(0, last));
endtask

initial begin
  if (test_selected("stash_faults")) begin
    wait_ready();
    test_stash_faults();
    st_finish_report();
    finish_test();
  end
end
