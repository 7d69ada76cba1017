// ============================================================================
// recommit_misses.svh : window remapped while its misses are in flight
// ============================================================================

longint rc_irq_rise = 0;
bit     rc_armed = 1'b0;

// COMMIT_DONE is the only enabled cause, so the first rise of o_irq marks the swap
always @(posedge clk) begin
  if (rc_armed && irq === 1'b1 && rc_irq_rise == 0) rc_irq_rise = cycle;
end

function automatic addr_t rc_translate(addr_t pa, logic [19:0] base, logic [19:0] remap);
  return {pa[39:20] - base + remap, pa[19:0]};
endfunction

// Whether a read returned memory's bytes at its translated address, with a
// message on the first difference when report is set
function automatic bit rc_read_ok(hly_axi_txn txn, logic [19:0] base, logic [19:0] remap,
                                  bit report, string what);
  addr_t beat_pa;
  logic [31:0] lanes;
  logic [7:0] expected;
  for (int beat = 0; beat <= int'(txn.len); beat++) begin
    if (txn.resp[beat] != 2'b00) begin
      if (report) begin
        tb_fail($sformatf("%s: %s beat %0d answered %0d", what, txn.describe(), beat, txn.resp[beat]
                ));
      end
      return 1'b0;
    end
    beat_pa = beat_addr(txn.addr, txn.len, txn.size, txn.burst, beat);
    lanes   = beat_lanes(beat_pa, txn.size);
    for (int lane = 0; lane < 32; lane++) begin
      if (!lanes[lane]) continue;
      expected =
          hly_mem_img_pkg::mem_read_byte(rc_translate({beat_pa[39:5], 5'(lane)}, base, remap));
      if (txn.rdata[beat][8*lane+:8] !== expected) begin
        if (report) begin
          tb_fail($sformatf(
                  "%s: %s beat %0d lane %0d is 0x%02h, expected 0x%02h",
                  what,
                  txn.describe(),
                  beat,
                  lane,
                  txn.rdata[beat][8*lane+:8],
                  expected
                  ));
        end
        return 1'b0;
      end
    end
  end
  return 1'b1;
endfunction

task automatic rc_round(int round, logic [19:0] old_remap, logic [19:0] new_remap, int before_count,
                        int after_count);
  localparam logic [19:0] BASE = 20'h001;
  hly_axi_txn early[$];
  hly_axi_txn late[$];
  hly_axi_txn txn;
  addr_t pa;
  longint commit_cycle;
  longint start;
  logic [31:0] status;
  int old_count = 0;
  int new_count = 0;
  bit old_ok;
  bit new_ok;
  int offset;

  // Reads of random lines of window 0, some of them cached from earlier rounds
  for (int i = 0; i < before_count; i++) begin
    pa  = {BASE, 14'($urandom_range(255)), 6'd0};
    txn = make_burst(1'b0, pa, 8'($urandom_range(1)), 3'd5, BURST_INCR, 6'($urandom_range(63)));
    // A 16-byte INCR read may cross into the next line, never into the next 4 KiB page
    if ($urandom_range(3) == 0) begin
      offset = $urandom_range(15);
      if (pa[11:6] == '1) offset = offset % 13;
      txn = make_burst(1'b0, pa + 40'(offset * 4), 8'd3, 3'd2, BURST_INCR, 6'($urandom_range(63)));
    end
    txn.model_on = 1'b0;
    host_push(i % HOSTS, txn);
    early.push_back(txn);
  end

  // Commit once misses are in flight at memory
  start = cycle;
  while (cw_mem_reads_open() < 16 && cycle - start < 5000) @(posedge clk);
  if (cw_mem_reads_open() == 0)
    tb_fail($sformatf("round %0d: no miss in flight at the commit", round));
  $display("recommit round %0d: %0d memory reads in flight at the commit", round,
           cw_mem_reads_open());
  cw_write(16'h10C, 32'(new_remap), 1'b0, "shadow WIN_REMAP[0]");
  rc_irq_rise = 0;
  rc_armed    = 1'b1;
  cw_write(16'h00C, 32'h1, 1'b0, "COMMIT with misses in flight");
  commit_cycle = cycle;

  // Reads pushed after the commit must use the new translation
  for (int i = 0; i < after_count; i++) begin
    pa = {BASE, 14'($urandom_range(255)), 6'd0};
    txn = make_burst(1'b0, pa, 8'd1, 3'd5, BURST_INCR, 6'($urandom_range(63)));
    txn.model_on = 1'b0;
    host_push(i % HOSTS, txn);
    late.push_back(txn);
  end

  start = cycle;
  do begin
    cw_read(16'h008, status);
    if (cycle - start > 20000) begin
      tb_fail($sformatf("round %0d: commit still pending after 20000 cycles", round));
      break;
    end
  end while (status[1]);
  hosts_wait_idle(50_000);
  rc_armed = 1'b0;
  if (rc_irq_rise == 0) begin
    tb_fail($sformatf("round %0d: o_irq never rose for COMMIT_DONE", round));
    rc_irq_rise = cycle;
  end

  // Each read decodes with the table of its acceptance. A read taken up to
  // the COMMIT write uses the old table and completes before the swap, and
  // a read taken after the swap uses the new one. A read taken one cycle
  // after the COMMIT write may go either way, because the port's ready can
  // be registered. Reads taken later while the commit is pending are errors.
  for (int i = 0; i < early.size() + late.size(); i++) begin
    txn = (i < early.size()) ? early[i] : late[i-early.size()];
    if (!txn.done) begin
      tb_fail($sformatf("round %0d: %s never completed", round, txn.describe()));
      continue;
    end
    old_ok = rc_read_ok(txn, BASE, old_remap, 1'b0, "");
    new_ok = rc_read_ok(txn, BASE, new_remap, 1'b0, "");
    if (txn.t_addr > commit_cycle + 1 && txn.t_addr < rc_irq_rise - 3) begin
      tb_fail($sformatf(
              "round %0d: %s accepted at %0d while the commit was pending (%0d to %0d)",
              round,
              txn.describe(),
              txn.t_addr,
              commit_cycle,
              rc_irq_rise
              ));
    end
    if (txn.t_addr <= commit_cycle || (txn.t_addr == commit_cycle + 1 && old_ok)) begin
      old_count++;
      void'(rc_read_ok(txn, BASE, old_remap, 1'b1, "accepted before the commit"));
      if (txn.t_done >= rc_irq_rise) begin
        tb_fail($sformatf(
                "round %0d: %s accepted at %0d with the old table, done at %0d after the swap at %0d",
                round,
                txn.describe(),
                txn.t_addr,
                txn.t_done,
                rc_irq_rise
                ));
      end
    end else if (txn.t_addr < rc_irq_rise - 3 && old_ok && txn.t_done < rc_irq_rise) begin
      old_count++;
    end else begin
      new_count++;
      void'(rc_read_ok(txn, BASE, new_remap, 1'b1, "accepted after the commit"));
    end
  end
  $display(
      "recommit round %0d: commit at %0d, swap by %0d, %0d reads under the old table, %0d under the new",
      round, commit_cycle, rc_irq_rise, old_count, new_count);
  if (new_count == 0 || old_count == 0) begin
    tb_fail($sformatf("round %0d: reads on only one side of the swap", round));
  end
  cw_expect(16'h20C, 32'hF_FFFF, 32'(new_remap), "active WIN_REMAP[0] after the swap");
  cw_expect(16'h020, 32'h0001_0000, 32'h0001_0000, "COMMIT_DONE");
  cw_write(16'h020, 32'h0001_0000, 1'b0, "INT_CAUSE clear");
endtask

task automatic test_recommit_misses();
  longint swap_seen;
  cw_write(16'h104, 32'h001, 1'b0, "WIN_BASE[0]");
  cw_write(16'h108, 32'h001, 1'b0, "WIN_LIMIT[0]");
  cw_write(16'h10C, 32'h101, 1'b0, "WIN_REMAP[0]");
  cw_write(16'h100, 32'h3, 1'b0, "WIN_CTRL[0]");
  cw_commit(2000, swap_seen);
  cw_write(16'h020, 32'hFFFF_FFFF, 1'b0, "INT_CAUSE clear");
  cw_write(16'h024, 32'h0001_0000, 1'b0, "INT_ENABLE COMMIT_DONE");
  g_mem[0].u_mem.set_latency_jitter(80);
  g_mem[1].u_mem.set_latency_jitter(80);

  rc_round(0, 20'h101, 20'h201, 64, 32);
  rc_round(1, 20'h201, 20'h101, 96, 32);
  rc_round(2, 20'h101, 20'h301, 96, 48);
  cw_write(16'h024, 32'h0, 1'b0, "INT_ENABLE clear");
endtask

initial begin
  if (test_selected("recommit_misses")) begin
    wait_ready();
    test_recommit_misses();
    finish_test();
  end
end
