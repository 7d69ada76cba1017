// ============================================================================
// stash_corner.svh : maintenance and write-back errors meeting ring data
// ============================================================================

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------

// Translated byte address of a line of ring 0
function automatic addr_t sc_ring_line(int line);
  return addr_t'(hly_model_translate(longint'({ST_RING0_MB, 20'h0}) + 64 * longint'(line)));
endfunction

// Ring lines [first, first+count) of memory against the model. Returns the
// number of lines that differ.
function automatic int sc_image_check(int first, int count, string what);
  longint la;
  int result;
  int failed = 0;
  for (int line = first; line < first + count; line++) begin
    la = longint'(sc_ring_line(line) >> 6);
    result = hly_model_line_check(la, hly_mem_img_pkg::mem_read_line(addr_t'(la) << 6), 0, cycle);
    if (result == 0) continue;
    failed++;
    if (failed > 8) continue;
    if (result < 0) tb_fail($sformatf("%s: ring line %0d unknown to the model", what, line));
    else tb_fail($sformatf("%s: ring line %0d: %s", what, line, hly_model_msg()));
  end
  $display("%s: %0d ring lines compared with memory, %0d differ", what, count, failed);
  return failed;
endfunction

// Whole-line reads of ring 0 lines [first, first+count), in runs of `run`.
// With `exact` set every line must hold the data of the burst that stored it.
task automatic sc_read_lines(int first, int count, int run, hly_stash_burst sent[$], bit exact,
                             string what);
  hly_axi_txn txn;
  bit [511:0] seen;
  int lines;
  int wrong = 0;
  for (int line = first; line < first + count; line += run) begin
    lines = (first + count - line < run) ? first + count - line : run;
    st_read({ST_RING0_MB, 20'h0} + addr_t'(64 * line), lines, $sformatf("%s: line %0d", what, line),
            txn);
    if (!txn.done || txn.rdata.size() != 2 * lines) begin
      tb_fail($sformatf("%s: read of line %0d returned %0d beats", what, line, txn.rdata.size()));
      continue;
    end
    for (int beat = 0; beat < 2 * lines; beat++) begin
      if (txn.resp[beat] !== 2'b00) begin
        tb_fail(
            $sformatf(
            "%s: line %0d beat %0d answered %0d", what, line + beat / 2, beat % 2, txn.resp[beat]));
      end
    end
    if (!exact) continue;
    for (int k = 0; k < lines; k++) begin
      seen = {txn.rdata[2*k+1], txn.rdata[2*k]};
      if (seen != sent[(line+k)/64].data[(line+k)%64]) begin
        wrong++;
        if (wrong <= 4) tb_fail($sformatf("%s: line %0d differs from its burst", what, line + k));
      end
    end
  end
  if (exact) begin
    $display("%s: lines %0d to %0d read, %0d differ from their bursts", what, first,
             first + count - 1, wrong);
  end else begin
    $display("%s: lines %0d to %0d read, responses checked", what, first, first + count - 1);
  end
endtask

// ----------------------------------------------------------------------------
// A range clean over a ring while bursts land in it
// ----------------------------------------------------------------------------

task automatic test_stash_clean_race(int port = 0);
  string what;
  int bursts = 96;
  int retired_first;
  int pending;
  longint started;
  longint done;
  what = $sformatf("clean race, port %0d", port);
  st_setup_port(port, 1'b0);
  st_port_ring(port, 0, ST_RING0_MB, 1, 0, 8'b0000_0001);
  st_channel(st_port_channel(port, 0), 0, 1'b1);
  mc_maint_range(sc_ring_line(0), sc_ring_line(int'(hly_model_stash_ring(0, RING_ENTRIES)) - 1));

  // Start the clean once a quarter of the bursts are in
  for (int i = 0; i < bursts; i++) st_port_send(port, st_burst(0, 32'(i), 4096));
  while (st_port_pending(port) > 3 * bursts / 4) @(posedge clk);
  st_port_poll_retired(port, what);
  retired_first = hly_model_stash_port_retired_count(port);
  mc_maint_start(MC_CLEAN, MC_RANGE, 0, started);
  pending = st_port_pending(port);
  if (pending == 0) tb_fail({what, ": every burst was sent before the clean started"});
  mc_maint_wait(200_000, done);
  $display("%s: %0d bursts retired before START, %0d still to send, %0d unsent at MAINT_DONE",
           what, retired_first, pending, st_port_pending(port));
  st_port_wait_quiet(port, 200_000, what);

  // Lines of bursts retired before START were dirty when the walker came
  void'(sc_image_check(0, 64 * retired_first, {what, ", retired before the clean"}));

  // Records and ring lines through a host port
  st_check_regs(what);
  st_port_check_records(port, 0, bursts - 1, what);
  st_check_ring(0, 0, 64 * bursts, what);

  // With traffic stopped a whole-cache clean leaves memory equal to the model
  hosts_wait_idle(200_000);
  mc_maint(MC_CLEAN, MC_ALL, 0, 200_000);
  void'(sc_image_check(0, 64 * bursts, {what, ", after the quiet clean"}));
  st_check_errlog(what);
endtask

// ----------------------------------------------------------------------------
// Write-back errors on ring lines being consumed
// ----------------------------------------------------------------------------

task automatic test_stash_consume_slverr(int port = 0);
  string what;
  hly_stash_burst sent[$];
  logic [31:0] info;
  logic [31:0] address;
  logic [31:0] high;
  logic [31:0] count;
  logic [31:0] causes;
  longint started;
  longint done;
  longint failed_beats;
  addr_t logged;
  what = $sformatf("consume slverr, port %0d", port);
  st_setup_port(port, 1'b1);
  st_port_ring(port, 0, ST_RING0_MB, 1, 0, 8'b0000_0001);
  st_channel(st_port_channel(port, 0), 0, 1'b1);

  // Write-backs of ring lines 128 to 255 answer SLVERR
  mem_wr_err(sc_ring_line(128), sc_ring_line(256) - 1, 2'b10);
  for (int i = 0; i < 8; i++) begin
    sent.push_back(st_burst(0, 32'(i), 4096));
    st_port_send(port, sent[i]);
  end
  st_port_wait_quiet(port, 100_000, what);
  st_errlog_clear();
  failed_beats = g_mem[0].u_mem.wr_err_beat_count + g_mem[1].u_mem.wr_err_beat_count;

  // Lines consumed before any write-back hold their bursts' data
  sc_read_lines(128, 32, 8, sent, 1'b1, {what, ", consumed first"});

  // A clean over the failing lines while the consumer reads most of them.
  // A line cleaned before its consume read has lost its bytes, so only the
  // response is checked, and the model allows any data.
  mc_maint_range(sc_ring_line(128), sc_ring_line(255));
  mc_maint_start(MC_CLEAN, MC_RANGE, 0, started);
  fork
    sc_read_lines(160, 64, 4, sent, 1'b0, {what, ", consumed during the clean"});
    mc_maint_wait(200_000, done);
  join

  // Lines 224 to 255 were dirty when the walker came, so each write-back is logged
  wait_cycles(20);
  reg_read(16'h030, info);
  reg_read(16'h034, address);
  reg_read(16'h038, high);
  reg_read(16'h03C, count);
  reg_read(16'h020, causes);
  logged = {high[7:0], address};
  $display("%s: ERRLOG_INFO 0x%08h address 0x%010h count %0d", what, info, logged, count[30:0]);
  if (!info[31] || info[4:0] != 5'(ERR_MEM_WR) || info[11:8] < 4'(ERR_SRC_SLICE)) begin
    tb_fail($sformatf("%s: ERRLOG_INFO 0x%08h, expected a slice's ERR_MEM_WR", what, info));
  end
  if (logged < sc_ring_line(160) || logged > sc_ring_line(255)) begin
    tb_fail($sformatf("%s: logged address 0x%010h is no cleaned ring line", what, logged));
  end
  if (count[30:0] < 32 || count[30:0] > 96) begin
    tb_fail($sformatf("%s: %0d write-back errors logged, expected 32 to 96", what, count[30:0]));
  end

  // Every line that memory answered with an error is logged on its own
  failed_beats = g_mem[0].u_mem.wr_err_beat_count + g_mem[1].u_mem.wr_err_beat_count - failed_beats;
  if (longint'(count[30:0]) != failed_beats) begin
    tb_fail(
        $sformatf(
        "%s: %0d write-back errors logged, memory failed %0d lines", what, count[30:0], failed_beats
        ));
  end
  if (!causes[ERR_MEM_WR])
    tb_fail($sformatf("%s: INT_CAUSE 0x%08h lacks ERR_MEM_WR", what, causes));

  // The lines that lost their bytes answer OKAY, the others hold their data
  sc_read_lines(224, 32, 8, sent, 1'b0, {what, ", after the clean"});
  sc_read_lines(0, 128, 64, sent, 1'b1, {what, ", lines before"});
  sc_read_lines(256, 256, 64, sent, 1'b1, {what, ", lines after"});
  st_port_check_records(port, 0, 7, what);

  // The ring still takes bursts after the failed write-backs
  reg_write(16'h410, 32'(hly_model_stash_ring(0, RING_VISIBLE)));
  for (int i = 8; i < 12; i++) begin
    sent.push_back(st_burst(0, 32'(i), 4096));
    st_port_send(port, sent[i]);
  end
  st_port_wait_quiet(port, 100_000, what);
  sc_read_lines(512, 256, 64, sent, 1'b1, {what, ", later bursts"});
  st_check_regs(what);
  st_port_check_records(port, 8, 11, what);
endtask

initial begin
  string name;
  int port = 0;
  if (test_selected("stash_clean_race")) name = "clean_race";
  else if (test_selected("stash_consume_slverr")) name = "consume_slverr";

  // The same cases on stash port 1
  if (name == "") begin
    port = 1;
    if (test_selected("stash2_clean_race")) name = "clean_race";
    else if (test_selected("stash2_consume_slverr")) name = "consume_slverr";
  end
  if (name != "") begin
    wait_ready();
    if (name == "clean_race") test_stash_clean_race(port);
    else test_stash_consume_slverr(port);
    st_finish_report();
    finish_test();
  end
end
