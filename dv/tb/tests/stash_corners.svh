// ============================================================================
// stash_corners.svh : corner cases of the stash, tracker and rings
// ============================================================================

// ----------------------------------------------------------------------------
// A burst that wraps the ring end and meets the consumer's line
// ----------------------------------------------------------------------------

task automatic test_stash_wrap_cons(int policy, int port = 0);
  string what;
  longint entries;
  hly_stash_burst burst;
  int count;
  what = $sformatf("wrap policy %0d port %0d", policy, port);
  st_setup_port(port, 1'b0);
  st_port_ring(port, 0, ST_RING0_MB, 1, policy, 8'b0000_0001);
  st_channel(st_port_channel(port, 0), sp_seq, 1'b1);
  entries = hly_model_stash_ring(0, RING_ENTRIES);

  // Fill to 20 lines short of the ring end, then free exactly one burst's room
  sp_send_lines(int'(entries) - 20 - 44, 1'b0, port);
  burst = st_burst(0, sp_seq, 44 * 64);
  sp_seq++;
  st_port_send(port, burst);
  st_port_wait_quiet(port, 100_000, what);
  st_check_ring(0, int'(entries) - 20 - 64, 64, what);
  reg_write(16'h410, 32'd44);

  // This burst wraps and ends on the consumer's line, the next does not fit
  st_port_send(port, st_burst(0, sp_seq, 4096));
  sp_seq++;
  st_port_send(port, st_burst(0, sp_seq, 4096));
  sp_seq++;
  count = hly_model_stash_port_count(port);
  if (policy == 0) begin
    st_port_wait_sent(port, 20_000, what);
    wait_cycles(2000);
    st_port_poll_retired(port, what);
    count = hly_model_stash_port_count(port);
    if (hly_model_stash_port_retired_count(port) != count - 1) begin
      tb_fail($sformatf(
              "%s: %0d of %0d bursts retired with the last one waiting for space",
              what,
              hly_model_stash_port_retired_count(
                  port
              ),
              count
              ));
    end
    sp_consume(64, what, port);
  end
  st_port_wait_quiet(port, 100_000, what);
  count = hly_model_stash_port_count(port);
  st_check_regs(what);
  st_port_check_records(port, count - 3, count - 1, what);
  st_check_ring(0, int'(entries) - 20, 84, what);
  sp_loss_report(what);
endtask

// ----------------------------------------------------------------------------
// Tracker: late duplicates after a gap, first bursts swapped
// ----------------------------------------------------------------------------

task automatic test_stash_tracker(int port = 0);
  hly_stash_burst bursts[$];
  logic [31:0] base;
  int count;
  st_setup_port(port, 1'b0);
  st_port_ring(port, 0, ST_RING0_MB, 1, 0, 8'b0000_0011);
  st_port_bubbles(port, 20);

  // First two bursts swapped after enable and after resync
  base = 32'hFFFF_FFFE;
  st_channel(st_port_channel(port, 0), base, 1'b1);
  bursts = {st_burst(0, base + 1, 64), st_burst(0, base, 128), st_burst(0, base + 2, 64)};
  foreach (bursts[i]) st_port_send(port, bursts[i]);
  st_port_wait_quiet(port, 20_000, "swapped after enable");
  st_check_regs("swapped after enable");
  base = 32'h7000_0000;
  st_resync(st_port_channel(port, 0), base);
  bursts = {st_burst(0, base + 1, 64), st_burst(0, base, 64), st_burst(0, base + 1, 64)};
  foreach (bursts[i]) st_port_send(port, bursts[i]);
  st_port_wait_quiet(port, 20_000, "swapped after resync");
  st_check_regs("swapped after resync");

  // X+1 arrives, a gap of 70 passes X, then X+1 again and X
  base = 32'h100;
  st_channel(st_port_channel(port, 1), base, 1'b1);
  bursts = {
    st_burst(1, base + 1, 64),
    st_burst(1, base + 70, 64),
    st_burst(1, base + 1, 64),
    st_burst(1, base, 64)
  };
  foreach (bursts[i]) st_port_send(port, bursts[i]);
  st_port_wait_quiet(port, 20_000, "duplicate after the gap");

  // A gap of 200 clears the history, so the resend of X+1 is late
  base = 32'h1000;
  st_resync(st_port_channel(port, 1), base);
  bursts = {
    st_burst(1, base + 1, 64),
    st_burst(1, base + 200, 64),
    st_burst(1, base + 1, 64),
    st_burst(1, base + 137, 64),
    st_burst(1, base + 138, 64)
  };
  foreach (bursts[i]) st_port_send(port, bursts[i]);
  st_port_wait_quiet(port, 20_000, "late after a long gap");

  // One burst every two cycles, short bursts of both channels
  st_port_bubbles(port, 0);
  for (int i = 0; i < 200; i++) begin
    st_port_send(port, st_burst(i % 2, (i % 2 == 0) ? 32'h7000_0002 + 32'(i / 2) :
                                base + 139 + 32'(i / 2), 64));
    st_port_send(port, st_burst(i % 2, 32'h7000_0002 + 32'(i / 3), 64));
  end
  st_port_wait_quiet(port, 50_000, "short bursts");
  count = hly_model_stash_port_count(port);
  st_check_regs("tracker");
  st_port_check_records(port, 0, count - 1, "tracker");
  $display("tracker, port %0d: %s", port, st_summary_port(port, 0, count - 1));
endtask

// ----------------------------------------------------------------------------
// Full record ring while a commit holds a read of the ring
// ----------------------------------------------------------------------------

task automatic test_stash_rec_full();
  longint records;
  logic [31:0] status;
  hly_axi_txn txn;
  int fill;
  st_setup(1'b0);
  st_ring(1, ST_RING1_MB, 2, 0, 8'b0000_0001);
  st_channel(0, 0, 1'b1);
  records = 16384;

  // The record ring fills, and four bursts wait at their ring decision
  fill = int'(records) + 4;
  for (int i = 0; i < fill; i++) st_send(st_burst(0, 32'(i), 64));
  st_wait_sent(200_000, "record ring fill");
  wait_cycles(2000);
  st_poll_retired("record ring full");
  if (hly_model_stash_retired_count() != int'(records)) begin
    tb_fail($sformatf(
            "record ring full: %0d records out, the ring holds %0d",
            hly_model_stash_retired_count(),
            records
            ));
  end

  // A commit changes the ring's window, and a read of the ring waits for it
  dt_set_window(ST_WIN_RING1, st_ring_win_ctrl(1, 1'b0, ST_RING_PART) | 32'h800, ST_RING1_MB,
                ST_RING1_MB + 1, ST_RING1_MB + ST_REMAP_OFFSET);
  reg_write(16'h00C, 32'h1);
  txn = make_burst(1'b0, {ST_RING1_MB, 20'h0} + 64 * 10, 8'd1, 3'd5, BURST_INCR, 6'd1);
  host_push(st_reader, txn);
  dt_wait_done(txn, 20_000, "ring read during the commit");
  do reg_read(16'h008, status); while (status[1]);
  hly_model_commit_done();

  // Room in the record ring lets the waiting bursts go
  reg_write(16'h510, 32'h0000_0010);
  st_wait_quiet(50_000, "record ring drained");
  st_check_regs("record ring full");
  st_check_records(int'(records) - 12, fill - 1, "record ring full");
  st_check_ring(1, fill - 64, 64, "record ring full");
endtask

// ----------------------------------------------------------------------------
// A burst waiting for backpressure space while its window is committed
// ----------------------------------------------------------------------------

task automatic test_stash_bp_commit(int port = 0);
  longint entries;
  logic [31:0] status;
  longint start;
  int count;
  st_setup_port(port, 1'b0);
  st_port_ring(port, 0, ST_RING0_MB, 1, 0, 8'b0000_0001);
  st_channel(st_port_channel(port, 0), sp_seq, 1'b1);
  entries = hly_model_stash_ring(0, RING_ENTRIES);
  sp_send_lines(int'(entries) + 128, 1'b0, port);
  st_port_wait_sent(port, 100_000, "fill");
  wait_cycles(3000);

  // The commit waits for the burst, which waits for the consumer
  dt_set_window(ST_WIN_RING0, st_ring_win_ctrl(0, 1'b0, ST_RING_PART) | 32'h800, ST_RING0_MB,
                ST_RING0_MB, ST_RING0_MB + ST_REMAP_OFFSET);
  reg_write(16'h00C, 32'h1);
  wait_cycles(2000);
  reg_read(16'h008, status);
  $display("bp commit: COMMIT_PENDING %0d with a burst waiting for space", status[1]);
  st_port_poll_retired(port, "bp commit");
  count = hly_model_stash_port_count(port);
  if (hly_model_stash_port_retired_count(port) != count - 2) begin
    tb_fail($sformatf(
            "bp commit: %0d of %0d bursts retired, two should wait for space",
            hly_model_stash_port_retired_count(
                port
            ),
            count
            ));
  end
  reg_write(16'h410, 32'(hly_model_stash_ring(0, RING_VISIBLE)));
  start = cycle;
  do begin
    reg_read(16'h008, status);
    if (cycle - start > 50_000) begin
      tb_fail("bp commit: commit still pending after the consumer made room");
      break;
    end
  end while (status[1]);
  hly_model_commit_done();
  st_port_wait_quiet(port, 50_000, "bp commit");
  count = hly_model_stash_port_count(port);
  st_check_regs("bp commit");
  st_port_check_records(port, count - 8, count - 1, "bp commit");
  st_check_ring(0, 0, 256, "bp commit");
endtask

// ----------------------------------------------------------------------------
// Consume reads racing the producer, for each policy
// ----------------------------------------------------------------------------

task automatic test_stash_consume_race();
  longint entries;
  bit producing;
  st_setup(1'b1);
  st_channel(0, sp_seq, 1'b1);
  for (int policy = 0; policy < 3; policy++) begin
    string what;
    what = $sformatf("consume race policy %0d", policy);
    st_ring(0, ST_RING0_MB, 1, policy, 8'b0000_0001);
    entries   = hly_model_stash_ring(0, RING_ENTRIES);
    producing = 1'b1;
    fork
      begin
        for (int i = 0; i < 3; i++) begin
          sp_send_lines(int'(entries) / 4, 1'b1);
          st_wait_sent(100_000, what);
          wait_cycles(1500);
        end
        producing = 1'b0;
      end
      while (producing || u_stash.pending() != 0) begin
        sp_consume(4096, what);
        wait_cycles(200);
      end
    join
    st_wait_quiet(100_000, what);
    sp_consume(4096, what);
    st_check_regs(what);
    $display("%s: %0d lines consumed so far", what, hly_model_stat(STAT_CONSUMES));
    if (policy == 0 && hly_model_stat(STAT_CONSUMES) == 0) tb_fail({what, ": no line consumed"});
    if (hly_model_stash_ring(0, RING_LOST) != 0) tb_fail({what, ": lines lost"});
    st_ring_off(0);
  end
  st_check_records(0, hly_model_stash_count() - 1, "consume race");
endtask

// ----------------------------------------------------------------------------
// Back-to-back 4 KiB bursts at the full port rate
// ----------------------------------------------------------------------------

task automatic test_stash_full_rate();
  int bursts = 120;
  longint first;
  longint last;
  longint allowed;
  hly_stash_burst sent[$];
  st_setup(1'b0);
  st_ring(1, ST_RING1_MB, 2, 0, 8'b0000_0001);
  st_channel(0, 0, 1'b1);
  for (int i = 0; i < bursts; i++) begin
    sent.push_back(st_burst(0, 32'(i), 4096));
    st_send(sent[i]);
  end
  st_wait_quiet(100_000, "full rate");
  first = sent[0].t_first;
  last = sent[bursts-1].t_last;
  allowed = longint'(bursts) * 65 + 200;
  $display("full rate: %0d beats in %0d cycles (allowed %0d)", bursts * 64, last - first + 1,
           allowed);
  if (last - first + 1 > allowed) begin
    tb_fail($sformatf(
            "full rate: %0d cycles for %0d bursts, more than %0d", last - first + 1, bursts, allowed
            ));
  end
  st_check_regs("full rate");
  st_check_records(0, bursts - 1, "full rate");
  st_check_ring(1, 0, bursts * 64, "full rate");
endtask

// ----------------------------------------------------------------------------
// Received length saturates at 65,535 beats
// ----------------------------------------------------------------------------

task automatic test_stash_long_burst();
  hly_stash_burst burst;
  bit [511:0] beat;
  st_setup(1'b0);
  st_ring(0, ST_RING0_MB, 1, 0, 8'b0000_0001);
  st_channel(0, 32'h10, 1'b1);
  burst = st_burst(0, 32'h10, 4096);
  for (int extra = 64; extra < 65_600; extra++) begin
    beat = {16{32'(extra)}};
    burst.data.push_back(beat);
    burst.keep.push_back('1);
  end
  st_send(burst);
  st_send(st_burst(0, 32'h10, 1024));
  st_send(st_burst(0, 32'h11, 64));
  st_wait_quiet(200_000, "long burst");
  st_check_records(0, hly_model_stash_count() - 1, "long burst");
  st_check_ring(0, 0, int'(hly_model_stash_ring(0, RING_FILL)), "long burst");
  st_check_regs("long burst");
  st_check_errlog("long burst");
endtask

initial begin
  string name;
  int port = 0;
  if (test_selected("stash_wrap_cons_bp")) name = "bp";
  else if (test_selected("stash_wrap_cons_ow")) name = "ow";
  else if (test_selected("stash_tracker")) name = "tracker";
  else if (test_selected("stash_rec_full")) name = "rec_full";
  else if (test_selected("stash_bp_commit")) name = "bp_commit";
  else if (test_selected("stash_consume_race")) name = "consume_race";
  else if (test_selected("stash_full_rate")) name = "full_rate";
  else if (test_selected("stash_long_burst")) name = "long_burst";

  // The same cases on stash port 1
  if (name == "") begin
    port = 1;
    if (test_selected("stash2_wrap_cons_bp")) name = "bp";
    else if (test_selected("stash2_wrap_cons_ow")) name = "ow";
    else if (test_selected("stash2_tracker")) name = "tracker";
    else if (test_selected("stash2_bp_commit")) name = "bp_commit";
  end
  if (name != "") begin
    wait_ready();
    case (name)
      "bp": test_stash_wrap_cons(0, port);
      "ow": test_stash_wrap_cons(1, port);
      "tracker": test_stash_tracker(port);
      "rec_full": test_stash_rec_full();
      "bp_commit": test_stash_bp_commit(port);
      "consume_race": test_stash_consume_race();
      "long_burst": test_stash_long_burst();
      default: test_stash_full_rate();
    endcase
    st_finish_report();
    finish_test();
  end
end
