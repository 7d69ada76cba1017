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

function automatic addr_t rc_record_addr(int index);
  return {ST_REC_WIN_MB, 20'h0} +
      addr_t'((hly_model_stash_record_la(index) << 6) - (longint'(ST_REC_MB) << 20));
endfunction

task automatic rc_compare_run(hly_axi_txn txn, int first, int lines, string what, ref int mismatches);
  bit [511:0] expected;
  bit [511:0] seen;
  if (!txn.done || txn.rdata.size() != 2 * lines) begin
    mismatches += lines;
    tb_fail($sformatf("%s: records %0d to %0d not read back", what, first, first + lines - 1));
    return;
  end
  for (int k = 0; k < lines; k++) begin
    hly_model_stash_record(first + k, expected);
    seen = {txn.rdata[2*k+1], txn.rdata[2*k]};
    rc_records_checked++;
    if (txn.resp[2*k] != 2'b00 || txn.resp[2*k+1] != 2'b00 || seen != expected) begin
      mismatches++;
      if (mismatches <= 8) begin
        tb_fail($sformatf(
                "%s: record %0d at 0x%010h\n  read     %s\n  expected %s",
                what,
                first + k,
                rc_record_addr(
                    first + k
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

// Every record of bursts [first, last] against the model
task automatic rc_check_records(int first, int last, string what);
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
    addr  = rc_record_addr(index);
    lines = 1;
    while (index + lines <= last && lines < RC_RUN_LINES &&
           hly_model_stash_record_la(index + lines) == hly_model_stash_record_la(index) + lines &&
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
      txns.push_back(make_burst(1'b0, rc_record_addr(starts[k]), 8'(2 * counts[k] - 1), 3'd5,
                                BURST_INCR, 6'(pick(0, 7))));
      host_push(st_reader, txns[$]);
    end
    foreach (txns[k]) dt_wait_done(txns[k], 50_000, $sformatf("%s: record run %0d", what, run + k));
    foreach (txns[k]) rc_compare_run(txns[k], starts[run+k], counts[run+k], what, mismatches);
  end
  $display("%s: records %0d to %0d read back in %0d runs, %0d differ", what, first, last,
           starts.size(), mismatches);
endtask
