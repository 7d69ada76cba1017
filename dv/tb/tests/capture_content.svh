// ============================================================================
// capture_content.svh : capture ring contents read back against the model
// ============================================================================

// ----------------------------------------------------------------------------
// Set-up
// ----------------------------------------------------------------------------

localparam int CC_RING = 0;

int cc_port = 0;
logic [31:0] cc_seq = 0;

function automatic logic [15:0] cc_regs(int ring);
  return 16'h300 + 16'(32 * ring);
endfunction

// Settings first, since they are refused once the ring is enabled
task automatic cc_capture_ring(int port, int ring, logic [19:0] base, int size, int log2_segs,
                               int post);
  reg_write(cc_regs(ring) + 16'h00, 32'(log2_segs));
  reg_write(cc_regs(ring) + 16'h04, 32'(post));
  st_port_ring(port, ring, base, size, 3, 8'b0000_0001);
endtask

// Ring 0 of the port in capture, in its window of 1 MiB, and channel 0
task automatic cc_setup(bit discard, int log2_segs, int post);
  void'($value$plusargs("PORT=%d", cc_port));
  st_setup_port(cc_port, discard);
  cc_capture_ring(cc_port, CC_RING, ST_RING0_MB, 1, log2_segs, post);
  st_channel(st_port_channel(cc_port, 0), 0, 1'b1);
  cc_seq = 0;
endtask

// Lines of one segment of a ring of `size` MiB
function automatic int cc_seg_lines(int size, int log2_segs);
  return (16384 * size) >> log2_segs;
endfunction

function automatic longint cc_lines();
  return hly_model_cap_ring(CC_RING, CAPF_LINES);
endfunction

// ----------------------------------------------------------------------------
// Traffic
// ----------------------------------------------------------------------------

task automatic cc_send(int lines);
  st_port_send(cc_port, st_burst(0, cc_seq, 64 * lines));
  cc_seq++;
endtask

// Bursts of random length that add up to `lines`
task automatic cc_send_lines(int lines);
  int length;
  while (lines > 0) begin
    length = (pick(0, 3) == 0) ? 64 : pick(1, 64);
    if (length > lines) length = lines;
    cc_send(length);
    lines -= length;
  end
endtask

task automatic cc_quiet(string what);
  st_port_wait_quiet(cc_port, 200_000, what);
endtask

task automatic cc_trigger(int ring);
  reg_write(cc_regs(ring) + 16'h08, 32'h1);
endtask

// ----------------------------------------------------------------------------
// Records
// ----------------------------------------------------------------------------

// Records [first, last] of a port in runs within a page. Each record first
// goes to the model, which ties an open trigger to the burst that carries
// its flag, and is then compared whole. A record whose place the model
// cannot settle yet is compared without words 7 and 10.
int cc_unsettled = 0;

task automatic cc_check_records(int port, int first, int last, string what);
  hly_axi_txn txns[$];
  int starts[$];
  int counts[$];
  bit [511:0] expected;
  bit [511:0] seen;
  int index;
  int lines;
  int verdict;
  int mismatches = 0;
  addr_t addr;

  index = first;
  while (index <= last) begin
    addr  = st_record_addr(port, index);
    lines = 1;
    while (index + lines <= last && lines < RC_RUN_LINES &&
           hly_model_stash_port_record_la(port, index + lines) ==
           hly_model_stash_port_record_la(port, index) + lines &&
           ((addr + addr_t'(64 * lines)) & 12'hFFF) != 0) begin
      lines++;
    end
    starts.push_back(index);
    counts.push_back(lines);
    index += lines;
  end

  for (int run = 0; run < starts.size(); run += RC_RUNS_IN_FLIGHT) begin
    txns.delete();
    for (int k = run; k < run + RC_RUNS_IN_FLIGHT && k < starts.size(); k++) begin
      txns.push_back(make_burst(1'b0, st_record_addr(port, starts[k]), 8'(2 * counts[k] - 1), 3'd5,
                                BURST_INCR, 6'(pick(0, 7))));
      host_push(st_reader, txns[$]);
    end
    foreach (txns[k]) dt_wait_done(txns[k], 50_000, $sformatf("%s: record run %0d", what, run + k));
    foreach (txns[k]) begin
      if (!txns[k].done || txns[k].rdata.size() != 2 * counts[run+k]) begin
        mismatches += counts[run+k];
        tb_fail($sformatf("%s: records from %0d not read back", what, starts[run+k]));
        continue;
      end
      for (int line = 0; line < counts[run+k]; line++) begin
        index = starts[run+k] + line;
        seen = {txns[k].rdata[2*line+1], txns[k].rdata[2*line]};
        verdict = hly_model_cap_seen(port, index, seen);
        if (verdict == 1) begin
          mismatches++;
          tb_fail($sformatf("%s: %s", what, hly_model_msg()));
          continue;
        end
        hly_model_stash_port_record(port, index, expected);
        if (verdict == 2) begin
          cc_unsettled++;
          seen[255:224] = expected[255:224];
          seen[351:320] = expected[351:320];
        end
        if (txns[k].resp[2*line] != 2'b00 || seen != expected) begin
          mismatches++;
          if (mismatches <= 8) begin
            tb_fail($sformatf(
                    "%s: record %0d of port %0d\n  read     %s word 10 %08h\n  expected %s word 10 %08h",
                    what, index, port, st_record_text(seen), seen[351:320],
                    st_record_text(expected), expected[351:320]));
          end
        end
      end
    end
  end
  $display("%s: records %0d to %0d of port %0d compared, %0d differ", what, first, last, port,
           mismatches);
endtask

// Every record of the port, then nothing left open in the model
int cc_checked = 0;

task automatic cc_check_new_records(string what);
  int last;
  last = hly_model_stash_port_count(cc_port) - 1;
  if (last >= cc_checked) cc_check_records(cc_port, cc_checked, last, what);
  cc_checked = last + 1;
  if (hly_model_cap_ring(CC_RING, CAPF_UNRESOLVED) != 0) begin
    tb_fail($sformatf("%s: no record carries the trigger flag of the open trigger", what));
  end
  if (hly_model_cap_ring(CC_RING, CAPF_UNSETTLED) != 0) begin
    tb_fail($sformatf("%s: %0d bursts of the ring still unsettled", what,
                      hly_model_cap_ring(CC_RING, CAPF_UNSETTLED)));
  end
endtask

// ----------------------------------------------------------------------------
// Registers
// ----------------------------------------------------------------------------

// CAP_STATUS, CAP_MISSED, RING_PROD and the two capture causes
task automatic cc_check_status(string what);
  logic [31:0] value;
  int causes;
  reg_read(cc_regs(CC_RING) + 16'h10, value);
  if (hly_model_cap_status_seen(CC_RING, int'(value)) != 0) tb_fail({what, ": ", hly_model_msg()});
  reg_read(cc_regs(CC_RING) + 16'h14, value);
  reg_read(16'h40C + 16'(32 * CC_RING), value);

  // CAP_LOCK may follow the lock by a cycle
  wait_cycles(4);
  reg_read(16'h020, value);
  causes = hly_model_cap_causes();
  if (value[22:21] !== 2'(causes >> 21)) begin
    tb_fail($sformatf("%s: INT_CAUSE bits 22:21 %b, expected %b", what, value[22:21],
                      2'(causes >> 21)));
  end
  reg_write(16'h020, 32'h0060_0000);
endtask

function automatic int cc_state();
  return int'(hly_model_cap_ring(CC_RING, CAPF_STATUS) >> 28) & 3;
endfunction

function automatic int cc_locked();
  return int'(hly_model_cap_ring(CC_RING, CAPF_STATUS)) & 16'hFFFF;
endfunction

// ----------------------------------------------------------------------------
// Segment read-back
// ----------------------------------------------------------------------------

// Every line of a segment read through the ring's window and compared with
// the data that the model placed there last. Lines of the trigger burst and
// later ones are post-trigger data, earlier ones pre-trigger data.
task automatic cc_check_segment(int ring, int segment, int trigger, string what, output int pre,
                                output int post);
  hly_axi_txn txn;
  bit [511:0] expected;
  bit [511:0] seen;
  longint lines;
  int owner;
  int differ = 0;
  pre   = 0;
  post  = 0;
  lines = hly_model_cap_ring(ring, CAPF_LINES);
  for (longint first = segment * lines; first < (segment + 1) * lines; first += 64) begin
    st_read({st_ring_base[ring], 20'h0} + addr_t'(64 * first), 64, $sformatf(
            "%s: segment %0d line %0d", what, segment, first), txn);
    if (!txn.done || txn.rdata.size() != 128) begin
      tb_fail($sformatf("%s: segment %0d lines from %0d not read back", what, segment, first));
      continue;
    end
    for (int k = 0; k < 64; k++) begin
      owner = hly_model_cap_line(ring, int'(first) + k, expected);
      if (owner < 0) continue;
      if (trigger >= 0 && owner >= trigger) post++;
      else pre++;
      seen = {txn.rdata[2*k+1], txn.rdata[2*k]};
      if (seen != expected) begin
        differ++;
        if (differ <= 4) begin
          tb_fail($sformatf("%s: segment %0d line %0d differs from burst %0d's data", what,
                            segment, first + k, owner));
        end
      end
    end
  end
  $display("%s: segment %0d read back, %0d pre-trigger and %0d post-trigger lines, %0d differ",
           what, segment, pre, post, differ);
endtask

// One capture on a quiet port: pre-trigger lines, the trigger, POST lines
// and some after the end burst, then the locked segment read back
task automatic cc_capture(int pre_lines, int after_lines, string what);
  int segment;
  int trigger;
  int pre;
  int post;
  segment = int'(hly_model_cap_ring(CC_RING, CAPF_STATUS) >> 16) & 15;
  cc_send_lines(pre_lines);
  cc_quiet(what);
  cc_check_new_records(what);
  cc_trigger(CC_RING);
  cc_check_status({what, " armed"});
  cc_send_lines(after_lines);
  cc_quiet(what);
  cc_check_new_records(what);
  cc_check_status({what, " locked"});
  if (!((cc_locked() >> segment) & 1)) tb_fail($sformatf("%s: segment %0d not locked", what, segment));
  trigger = int'(hly_model_cap_ring(CC_RING, CAPF_TRIGGER));
  cc_check_segment(CC_RING, segment, trigger, what, pre, post);
  if (pre == 0 || post == 0) begin
    tb_fail($sformatf("%s: %0d pre-trigger and %0d post-trigger lines in the segment", what, pre,
                      post));
  end
endtask

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------

// Captures on a quiet port, one whose trigger is written during traffic, and
// frees. The trigger burst is taken from the records of the racing capture.
task automatic test_capture_lock();
  int pre;
  int post;
  int segment;
  cc_setup(1'b0, 4, 300);
  cc_capture(int'(cc_lines()) * 3 / 2, 300 + 400, "capture_lock first");

  // Trigger during traffic
  segment = int'(hly_model_cap_ring(CC_RING, CAPF_STATUS) >> 16) & 15;
  fork
    cc_send_lines(900);
    begin
      wait_cycles(pick(100, 400));
      cc_trigger(CC_RING);
    end
  join
  cc_send_lines(400);
  cc_quiet("capture_lock racing");
  cc_check_new_records("capture_lock racing");
  cc_check_status("capture_lock racing");
  if (cc_locked() != 32'h3 || cc_state() != 0) begin
    tb_fail($sformatf("capture_lock racing: CAP_STATUS 0x%08h by the model",
                      hly_model_cap_ring(CC_RING, CAPF_STATUS)));
  end
  cc_check_segment(CC_RING, segment, int'(hly_model_cap_ring(CC_RING, CAPF_TRIGGER)),
                   "capture_lock racing", pre, post);
  if (post == 0) tb_fail("capture_lock racing: no post-trigger line");

  // Free the first segment, keep the second
  reg_write(cc_regs(CC_RING) + 16'h0C, 32'h1);
  cc_check_status("capture_lock free");
  cc_capture(200, 300 + 100, "capture_lock after free");
  reg_write(cc_regs(CC_RING) + 16'h0C, 32'hFFFF);
  cc_check_status("capture_lock free all");
  st_check_regs("capture_lock");
endtask

// POST 0: the trigger burst is also the end burst
task automatic test_capture_post0();
  cc_setup(1'b0, 3, 0);
  cc_capture(int'(cc_lines()) + 500, 200, "capture_post0");
  if (hly_model_cap_ring(CC_RING, CAPF_TRIGGER) != hly_model_cap_ring(CC_RING, CAPF_END)) begin
    tb_fail("capture_post0: trigger burst and end burst differ in the model");
  end
  st_check_regs("capture_post0");
endtask

// The largest POST: the trigger burst survives its own post-trigger data
task automatic test_capture_post_max();
  bit [511:0] data;
  int trigger;
  cc_setup(1'b0, 4, cc_seg_lines(1, 4) - 64);
  cc_capture(int'(cc_lines()) + 300, int'(cc_lines()), "capture_post_max");
  trigger = int'(hly_model_cap_ring(CC_RING, CAPF_TRIGGER));
  if (hly_model_cap_line(CC_RING, hly_model_stash_port_field(cc_port, trigger, FIELD_OFFSET), data)
      != trigger) begin
    tb_fail("capture_post_max: the trigger burst's first line was overwritten in the model");
  end
  st_check_regs("capture_post_max");
endtask

// An end burst that runs over the segment end and wraps to its first line
task automatic test_capture_wrap_end();
  int lines;
  int end_burst;
  int trigger;
  int pre;
  int post;
  cc_setup(1'b0, 4, 100);
  lines = int'(cc_lines());

  // The trigger burst lands 100 lines before the segment end
  cc_send_lines(2 * lines - 100);
  cc_quiet("capture_wrap_end");
  if (hly_model_cap_ring(CC_RING, CAPF_CURSOR) != lines - 100) begin
    tb_fail($sformatf("capture_wrap_end: cursor %0d", hly_model_cap_ring(CC_RING, CAPF_CURSOR)));
  end
  cc_trigger(CC_RING);
  cc_send(64);
  cc_send(64);
  cc_send(64);
  cc_quiet("capture_wrap_end");
  cc_check_new_records("capture_wrap_end");
  cc_check_status("capture_wrap_end");
  trigger   = int'(hly_model_cap_ring(CC_RING, CAPF_TRIGGER));
  end_burst = int'(hly_model_cap_ring(CC_RING, CAPF_END));
  if (end_burst != trigger + 1 ||
      hly_model_stash_port_field(cc_port, end_burst, FIELD_OFFSET) != lines - 36) begin
    tb_fail($sformatf("capture_wrap_end: end burst %0d at line %0d", end_burst,
                      hly_model_stash_port_field(cc_port, end_burst, FIELD_OFFSET)));
  end
  cc_check_segment(CC_RING, 0, trigger, "capture_wrap_end", pre, post);
  if (post != 128) tb_fail($sformatf("capture_wrap_end: %0d post-trigger lines", post));
  st_check_regs("capture_wrap_end");
endtask

// Whole-line reads through a DISCARD window while capture goes on return
// data and consume nothing, so every line still holds the stash data after
localparam int CC_DISCARD_READS = 300;

task automatic test_capture_discard();
  hly_axi_txn txn;
  bit running;
  int pre;
  int post;
  int lines;
  int reads = 0;
  cc_setup(1'b1, 4, 200);
  lines = int'(cc_lines());
  cc_send_lines(lines);
  cc_quiet("capture_discard fill");
  running = 1'b1;
  fork
    begin
      cc_send_lines(3 * lines);
      st_port_wait_sent(cc_port, 200_000, "capture_discard");
      running = 1'b0;
    end
    while (running || reads < CC_DISCARD_READS) begin
      st_read({st_ring_base[CC_RING], 20'h0} + addr_t'(64 * pick(0, lines - 2)), pick(1, 2),
              "capture_discard read", txn);
      reads++;
    end
  join
  cc_quiet("capture_discard");
  cc_check_new_records("capture_discard");
  cc_check_segment(CC_RING, 0, -1, "capture_discard first pass", pre, post);
  cc_check_segment(CC_RING, 0, -1, "capture_discard second pass", pre, post);
  if (pre != lines) tb_fail($sformatf("capture_discard: %0d of %0d lines written", pre, lines));

  // A locked segment read twice through the same window
  cc_capture(100, 300, "capture_discard locked");
  cc_check_segment(CC_RING, 0, int'(hly_model_cap_ring(CC_RING, CAPF_TRIGGER)),
                   "capture_discard locked again", pre, post);
  $display("capture_discard: %0d reads during capture", reads);
  st_check_regs("capture_discard");
endtask

// Target 1 with its ring in capture: 4 KiB bursts at 25.6 GB/s without
// backpressure, triggers written during the stream, every record compared
localparam logic [19:0] CC_T1_RING_MB = 20'h040;
localparam int CC_T1_RING_MBS = 16;
localparam int CC_T1_WIN_RING = 4;
localparam int CC_T1_RING = 2;

task automatic test_capture_target1();
  longint cycles = 200_000;
  longint stalls;
  longint first_stall;
  longint start;
  int bursts = 0;
  int last;
  int triggers = 0;
  int pre;
  int post;
  bit running;
  void'($value$plusargs("CYCLES=%d", cycles));

  st_setup(1'b0);
  dt_set_window(CC_T1_WIN_RING, st_ring_win_ctrl(CC_T1_RING, 1'b0, ST_RING_PART), CC_T1_RING_MB,
                CC_T1_RING_MB + CC_T1_RING_MBS - 1, CC_T1_RING_MB + ST_REMAP_OFFSET);
  commit_windows(10_000);
  cc_capture_ring(0, CC_T1_RING, CC_T1_RING_MB, CC_T1_RING_MBS, 4,
                  cc_seg_lines(CC_T1_RING_MBS, 4) / 2);
  st_channel(0, 0, 1'b1);

  u_stash.set_pace(889);
  u_stash.count_stalls(1'b1);
  start   = cycle;
  running = 1'b1;
  fork
    begin
      while (cycle - start < cycles) begin
        while (u_stash.pending() < 4) begin
          st_send(st_burst(0, 32'(bursts), 4096));
          bursts++;
        end
        @(posedge clk);
      end
      running = 1'b0;
    end

    // Records of retired bursts, then a trigger whenever none is open
    while (running) begin
      wait_cycles(10_000);
      st_poll_retired("capture_target1");
      last = hly_model_stash_port_retired_count(0) - 1;
      if (last >= cc_checked) cc_check_records(0, cc_checked, last, "capture_target1");
      cc_checked = last + 1;
      if (running && hly_model_cap_ring(CC_T1_RING, CAPF_UNRESOLVED) == 0 &&
          (hly_model_cap_ring(CC_T1_RING, CAPF_STATUS) >> 28) == 0) begin
        if ((hly_model_cap_ring(CC_T1_RING, CAPF_STATUS) & 16'hFFFF) != 0) begin
          reg_write(cc_regs(CC_T1_RING) + 16'h0C, 32'hFFFF);
        end
        cc_trigger(CC_T1_RING);
        triggers++;
      end
    end

    for (int h = 1; h < HOSTS; h++) begin
      automatic int host = h;
      fork
        while (running) begin
          st_host_traffic(host, 1, {ST_HOST_MB, 20'h0}, {ST_HOST_MB, 20'h0} + 'hF_FFFF, 1, 5);
        end
      join_none
    end
  join_any
  while (running) @(posedge clk);
  st_wait_sent(50_000, "capture_target1");
  hosts_wait_idle(50_000);
  wait_cycles(200);

  stalls      = u_stash.stall_cycles;
  first_stall = u_stash.stall_first;
  u_stash.count_stalls(1'b0);
  st_wait_quiet(100_000, "capture_target1");
  last = hly_model_stash_count() - 1;
  if (last >= cc_checked) cc_check_records(0, cc_checked, last, "capture_target1");
  if (hly_model_cap_ring(CC_T1_RING, CAPF_UNRESOLVED) != 0 ||
      hly_model_cap_ring(CC_T1_RING, CAPF_UNSETTLED) != 0) begin
    tb_fail("capture_target1: a trigger or a burst of the ring left open in the model");
  end

  $display("capture_target1: %0d bursts, %0d triggers, %0d segments locked", bursts, triggers,
           hly_model_cap_ring(CC_T1_RING, CAPF_LOCKS));
  $display("capture_target1_tready_low_cycles=%0d", stalls);
  if (stalls != 0) begin
    tb_fail($sformatf("capture_target1: TREADY low in %0d cycles with a beat waiting, first at %0d",
                      stalls, first_stall));
  end
  if (hly_model_cap_ring(CC_T1_RING, CAPF_LOCKS) == 0) tb_fail("capture_target1: no segment locked");
  for (int segment = 0; segment < 16; segment++) begin
    if (((hly_model_cap_ring(CC_T1_RING, CAPF_STATUS) >> segment) & 1) != 0) begin
      cc_check_segment(CC_T1_RING, segment, int'(hly_model_cap_ring(CC_T1_RING, CAPF_TRIGGER)),
                       "capture_target1", pre, post);
      break;
    end
  end
  st_check_regs("capture_target1");
endtask

initial begin
  if (test_selected("capture_lock")) begin
    wait_ready();
    test_capture_lock();
    st_finish_report();
    finish_test();
  end
end

initial begin
  if (test_selected("capture_post0")) begin
    wait_ready();
    test_capture_post0();
    st_finish_report();
    finish_test();
  end
end

initial begin
  if (test_selected("capture_post_max")) begin
    wait_ready();
    test_capture_post_max();
    st_finish_report();
    finish_test();
  end
end

initial begin
  if (test_selected("capture_wrap_end")) begin
    wait_ready();
    test_capture_wrap_end();
    st_finish_report();
    finish_test();
  end
end

initial begin
  if (test_selected("capture_discard")) begin
    wait_ready();
    test_capture_discard();
    st_finish_report();
    finish_test();
  end
end

initial begin
  if (test_selected("capture_target1")) begin
    wait_ready();
    test_capture_target1();
    st_finish_report();
    finish_test();
  end
end
