// ============================================================================
// race_common.svh : bulk record checks and register race helpers
// ============================================================================

// ----------------------------------------------------------------------------
// Bulk record read-back
// ----------------------------------------------------------------------------

// Records are read in runs of up to 64 slots that stay inside one 4 KiB page,
// several runs in flight on the reader port.
localparam int RC_RUN_LINES = 64;
localparam int RC_RUNS_IN_FLIGHT = 8;

int rc_records_checked = 0;

task automatic rc_compare_run(int port, hly_axi_txn txn, int first, int lines, string what,
                              ref int mismatches);
  bit [511:0] expected;
  bit [511:0] seen;
  if (!txn.done || txn.rdata.size() != 2 * lines) begin
    mismatches += lines;
    tb_fail($sformatf("%s: records %0d to %0d not read back", what, first, first + lines - 1));
    return;
  end
  for (int k = 0; k < lines; k++) begin
    hly_model_stash_port_record(port, first + k, expected);
    seen = {txn.rdata[2*k+1], txn.rdata[2*k]};
    rc_records_checked++;
    if (txn.resp[2*k] != 2'b00 || txn.resp[2*k+1] != 2'b00 || seen != expected) begin
      mismatches++;
      if (mismatches <= 8) begin
        tb_fail($sformatf(
                "%s: record %0d of port %0d at 0x%010h\n  read     %s\n  expected %s",
                what,
                first + k,
                port,
                st_record_addr(
                    port, first + k
                ),
                st_record_text(
                    seen
                ),
                st_record_text(
                    expected
                )
                ));
      end
    end
  end
endtask

// Every record of a port's bursts [first, last] against the model. A raw
// read only hands the records to the model, to resolve a race episode.
task automatic rc_port_read_records(int port, int first, int last, bit raw, string what);
  hly_axi_txn txns[$];
  int starts[$];
  int counts[$];
  int index;
  int lines;
  int mismatches = 0;
  addr_t addr;

  // Runs of consecutive slots within a page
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

  // Read and compare, a few runs at a time
  for (int run = 0; run < starts.size(); run += RC_RUNS_IN_FLIGHT) begin
    txns.delete();
    for (int k = run; k < run + RC_RUNS_IN_FLIGHT && k < starts.size(); k++) begin
      txns.push_back(make_burst(1'b0, st_record_addr(port, starts[k]), 8'(2 * counts[k] - 1), 3'd5,
                                BURST_INCR, 6'(pick(0, 7))));
      txns[$].model_on = !raw;
      host_push(st_reader, txns[$]);
    end
    foreach (txns[k]) dt_wait_done(txns[k], 50_000, $sformatf("%s: record run %0d", what, run + k));
    foreach (txns[k]) begin
      if (raw) rc_hand_run(txns[k], starts[run+k], counts[run+k], what);
      else rc_compare_run(port, txns[k], starts[run+k], counts[run+k], what, mismatches);
    end
  end
  if (!raw) begin
    $display("%s: records %0d to %0d%s read back in %0d runs, %0d differ", what, first, last,
             port == 0 ? "" : " of port 1", starts.size(), mismatches);
  end
endtask

task automatic rc_read_records(int first, int last, bit raw, string what);
  rc_port_read_records(0, first, last, raw, what);
endtask

task automatic rc_check_records(int first, int last, string what);
  rc_port_read_records(0, first, last, 1'b0, what);
endtask

task automatic rc_port_check_records(int port, int first, int last, string what);
  rc_port_read_records(port, first, last, 1'b0, what);
endtask

task automatic rc_hand_run(hly_axi_txn txn, int first, int lines, string what);
  if (!txn.done || txn.rdata.size() != 2 * lines) begin
    tb_fail($sformatf("%s: records %0d to %0d not read back", what, first, first + lines - 1));
    return;
  end
  for (int k = 0; k < lines; k++) begin
    if (txn.resp[2*k] != 2'b00 || txn.resp[2*k+1] != 2'b00) begin
      tb_fail($sformatf("%s: record %0d read answered %0d", what, first + k, txn.resp[2*k]));
    end
    hly_model_race_seen(first + k, {txn.rdata[2*k+1], txn.rdata[2*k]});
  end
endtask

// ----------------------------------------------------------------------------
// Race episodes
// ----------------------------------------------------------------------------

// A burst whose last beat (for CH_CTRL.EN its first beat) is taken after the
// access cycle of a register write is handled under the written value
int rc_slack = 1;

int rc_first = 0;
bit rc_stop = 1'b0;
int rc_episodes = 0;
longint rc_racing_refusals = 0;
longint rc_ambiguous = 0;

// The first line of every stored burst read through the final windows. A
// commit's records do not tell under which table a burst was decided, but
// whether its line is found at the final translation does.
task automatic rc_probe_lines(string what);
  hly_axi_txn txns[$];
  int sent[$];
  longint addr;
  foreach (u_stash.sent[i]) begin
    if (u_stash.sent[i].index < rc_first) continue;
    addr = hly_model_race_probe(u_stash.sent[i].index);
    if (addr < 0) continue;
    txns.push_back(make_burst(1'b0, addr_t'(addr), 8'd1, 3'd5, BURST_INCR, 6'(pick(0, 7))));
    txns[$].model_on = 1'b0;
    sent.push_back(i);
  end

  // A few probes in flight at a time
  for (int first = 0; first < txns.size(); first += RC_RUNS_IN_FLIGHT) begin
    for (int k = first; k < first + RC_RUNS_IN_FLIGHT && k < txns.size(); k++) host_push(st_reader, txns[k]);
    for (int k = first; k < first + RC_RUNS_IN_FLIGHT && k < txns.size(); k++) begin
      dt_wait_done(txns[k], 20_000, $sformatf("%s: probe of burst %0d", what, u_stash.sent[sent[k]].index));
      if (txns[k].done && txns[k].rdata.size() == 2 && txns[k].resp[0] == 2'b00) begin
        hly_model_race_line(u_stash.sent[sent[k]].index,
                            {txns[k].rdata[1], txns[k].rdata[0]} == u_stash.sent[sent[k]].data[0]);
      end
    end
  end
endtask

// Loss counters, consumer pointers and E of the quiet block, as further
// evidence for the model. Ring and channel numbers pair up by index.
task automatic rc_read_final();
  logic [31:0] lo;
  logic [31:0] hi;
  logic [31:0] cons;
  logic [31:0] expect_seq;
  logic err;
  u_apb.write(16'h800, 32'h1, err);
  for (int k = 0; k < RINGS; k++) begin
    u_apb.read(16'h418 + 16'(32 * k), lo, err);
    u_apb.read(16'h41C + 16'(32 * k), hi, err);
    u_apb.read(16'h410 + 16'(32 * k), cons, err);
    u_apb.read(16'h608 + 16'(16 * k), expect_seq, err);
    hly_model_race_final(k, {hi, lo}, int'(cons), int'(expect_seq));
  end
endtask

task automatic rc_begin();
  void'($value$plusargs("RACE_SLACK=%d", rc_slack));
  rc_first = hly_model_stash_count();
  hly_model_race_begin(rc_slack, cycle);
endtask

// Quiet the stash, hand every record of the episode to the model, which
// must find cuts of the writes that explain them, then read them back again
// against the model's replay
task automatic rc_resolve(string what);
  int last;
  st_wait_quiet(300_000, what);
  last = hly_model_stash_count() - 1;
  foreach (u_stash.sent[i]) begin
    if (u_stash.sent[i].index >= rc_first) hly_model_race_first(u_stash.sent[i].index, u_stash.sent[i].t_first);
  end
  if (last >= rc_first) rc_read_records(rc_first, last, 1'b1, what);
  if (hly_model_race_commits() != 0) rc_probe_lines(what);
  rc_read_final();
  // The model cannot follow the block past an episode it cannot explain
  if (hly_model_race_resolve(cycle) != 0) begin
    tb_fail($sformatf("%s: %s", what, hly_model_msg()));
    rc_stop = 1'b1;
    finish_test();
  end
  rc_episodes++;
  rc_ambiguous += hly_model_race_stat(2);
  rc_racing_refusals += hly_model_race_stat(3);
  $display("%s: episode of %0d bursts and %0d writes resolved, %0d writes raced bursts, %0d search steps",
           what, hly_model_race_stat(4), hly_model_race_stat(1), hly_model_race_stat(2),
           hly_model_race_stat(0));
  if (last >= rc_first) rc_check_records(rc_first, last, what);
endtask
