// ============================================================================
// tb_host_tests.svh : tests of the host port unit testbench
// ============================================================================

// ----------------------------------------------------------------------------
// Jobs: transactions checked when they finish
// ----------------------------------------------------------------------------

class job_t;
  hly_axi_txn       txn;
  expect_t          expected;
  logic       [1:0] resp;
  bit               check_memory;
  bit               applied;
  bit               checked;
  string            what;
endclass

job_t jobs[$];

// Writes are checked at the edge their B arrives, so that their bytes must
// already be in the stand-ins' memory
always @(posedge clk) begin
  foreach (jobs[i]) begin
    job_t job;
    job = jobs[i];
    if (!job.checked && job.txn.done && rst_n) begin
      job.checked = 1'b1;
      if (job.txn.write) begin
        check_b(job.txn, job.resp, job.what);
        if (job.resp == 2'b00 || job.resp == 2'b10 && job.txn.wlast_beat != int'(job.txn.len)) begin
          if (!job.applied) apply_write(job.txn);
          if (job.check_memory) check_performed(job.txn, job.what);
        end
      end else begin
        check_read(job.txn, job.expected, job.what);
      end
    end
  end
  while (jobs.size() != 0 && jobs[0].checked) void'(jobs.pop_front());
end

// Push a transaction; a read's expected data is taken from the reference now
function automatic job_t issue(hly_axi_txn txn, logic [1:0] resp, string what);
  job_t job;
  job = new();
  txn.model_on = 1'b0;
  job.txn = txn;
  job.resp = resp;
  job.what = what;
  job.check_memory = 1'b1;
  if (!txn.write) job.expected = snapshot(txn, resp);
  jobs.push_back(job);
  u_host.push(txn);
  return job;
endfunction

task automatic wait_room(int depth);
  while (u_host.aw_queue.size() + u_host.ar_queue.size() >= depth) @(posedge clk);
endtask

task automatic drain(longint limit, string what);
  longint start;
  start = cycle;
  while (jobs.size() != 0) begin
    if (cycle - start > limit) begin
      fail($sformatf("%s: %0d transactions not finished after %0d cycles", what, jobs.size(), limit
           ));
      jobs.delete();
      return;
    end
    @(posedge clk);
  end
endtask

// Page p of window w
function automatic addr_t page(int w, int p);
  if (p < 0 || p > 255) fail($sformatf("page %0d outside the window's MiB", p));
  return host_addr(w, addr_t'(p) * 4096);
endfunction

// Random legal burst inside one page
function automatic hly_axi_txn page_burst(bit write, int w, int p);
  hly_axi_txn txn;
  txn = random_burst(write, page(w, p), page(w, p) + 4095, FAULT_NONE);
  txn.id = 6'(pick(0, 15));
  return txn;
endfunction

// ----------------------------------------------------------------------------
// bursts: every burst type and size, written once per page and read back
// ----------------------------------------------------------------------------

task automatic test_bursts();
  int windows[4] = '{W_NORMAL, W_BYPASS, W_ISO, W_UNCACHED};
  int count = 160;
  void'($value$plusargs("COUNT=%d", count));
  if (count > 160) count = 160;
  u_host.set_backpressure(60, 60);
  u_host.set_late_w(20, 30);
  u_host.set_gaps(10, 10);
  u_host.set_outstanding(32, 32);

  // Writes each in a page of its own, reads of untouched pages beside them
  for (int i = 0; i < count; i++) begin
    int w = windows[i%4];
    wait_room(6);
    void'(issue(page_burst(1'b1, w, i), 2'b00, $sformatf("write %0d", i)));
    if (i % 2 == 0) begin
      void'(issue(page_burst(1'b0, windows[(i/2)%4], 160 + i / 2), 2'b00,
                  $sformatf("cold read %0d", i)));
    end
  end
  drain(100_000, "write phase");

  // Every written page read back twice, with R and B held back harder
  u_host.set_backpressure(25, 25);
  for (int i = 0; i < count; i++) begin
    wait_room(6);
    void'(issue(page_burst(1'b0, windows[i%4], i), 2'b00, $sformatf("read back %0d", i)));
    void'(issue(page_burst(1'b0, windows[i%4], i), 2'b00, $sformatf("read back %0d", i)));
  end
  drain(100_000, "read phase");
endtask

// ----------------------------------------------------------------------------
// errors: DECERR, burst errors, WLAST errors and SLVERR lines among good traffic
// ----------------------------------------------------------------------------

task automatic test_errors();
  int decerr = 0;
  int burst = 0;
  int wlast = 0;
  int count = 200;
  void'($value$plusargs("COUNT=%d", count));
  if (count > 200) count = 200;
  u_host.set_backpressure(70, 70);
  u_host.set_outstanding(16, 16);

  // Error lines of the crossbar in pages 200 to 203
  for (int line = 0; line < 256; line += 5) begin
    xbar_err_line[(xlate(page(W_NORMAL, 200))>>6)+line] = 1'b1;
  end

  for (int i = 0; i < count; i++) begin
    hly_axi_txn txn;
    int roll = pick(0, 99);
    bit write = pick(0, 1);
    wait_room(4);
    if (roll < 15) begin
      addr_t low = {MB_NONE, 20'h0} + addr_t'(pick(0, 15)) * 4096;
      txn = random_burst(write, low, low + 4095, FAULT_NONE);
      txn.id = 6'(pick(0, 3));
      void'(issue(txn, 2'b11, $sformatf("DECERR %0d", i)));
      decerr++;
    end else if (roll < 35) begin
      txn = random_burst(
          write,
          page(
              (i % 2 == 0) ? W_NORMAL : W_UNCACHED, 210 + i % 40
          ),
          page(
              (i % 2 == 0) ? W_NORMAL : W_UNCACHED, 210 + i % 40
          ) + 4095,
          fault_e'(pick(
              FAULT_WRAP_LEN, FAULT_SIZE))
      );
      txn.id = 6'(pick(0, 3));
      void'(issue(txn, 2'b10, $sformatf("burst error %0d", i)));
      burst++;
    end else if (roll < 50) begin
      txn = random_burst(
          1'b1,
          page(
              W_NORMAL, i
          ),
          page(
              W_NORMAL, i
          ) + 4095,
          fault_e'(pick(
              FAULT_WLAST_EARLY, FAULT_WLAST_LATE))
      );
      txn.id = 6'(pick(0, 3));
      void'(issue(
          txn, (txn.wlast_beat != int'(txn.len)) ? 2'b10 : 2'b00, $sformatf("WLAST %0d", i)
      ));
      if (txn.wlast_beat != int'(txn.len)) wlast++;
    end else if (roll < 70) begin
      txn = random_burst(1'b0, page(W_NORMAL, 200), page(W_NORMAL, 200) + 4 * 4096 - 1, FAULT_NONE);
      txn.id = 6'(pick(0, 3));
      void'(issue(txn, 2'b00, $sformatf("read of error lines %0d", i)));
    end else if (roll < 85) begin
      txn = page_burst(write, W_NORMAL, i);
      txn.id = 6'(pick(0, 3));
      void'(issue(txn, 2'b00, $sformatf("good %0d", i)));
    end else begin
      // Uncached traffic around the failing uncached bursts
      txn = page_burst(write, W_UNCACHED, 100 + i % 40);
      txn.id = 6'(pick(0, 3));
      void'(issue(txn, 2'b00, $sformatf("good uncached %0d", i)));
    end
  end
  drain(100_000, "error phase");

  // WLAST writes and good writes read back
  for (int i = 0; i < count; i++) begin
    wait_room(4);
    void'(issue(page_burst(1'b0, W_NORMAL, i), 2'b00, $sformatf("read back %0d", i)));
  end
  drain(100_000, "read back");

  // Nothing of a failed burst reached the crossbar
  for (int p = 210; p < 251; p++) begin
    for (int line = 0; line < 64; line++) begin
      if (xbar_lines.exists((xlate(page(W_NORMAL, p)) >> 6) + line)) begin
        fail($sformatf("line %0d of burst-error page %0d was requested", line, p));
        break;
      end
    end
  end
  $display("errors: %0d DECERR, %0d burst errors, %0d WLAST errors issued", decerr, burst, wlast);
  $display("errors: logged %0d DECERR, %0d burst, %0d WLAST", count_errors(ERR_DECERR),
           count_errors(ERR_BURST), count_errors(ERR_WLAST));
  if (count_errors(ERR_DECERR) != decerr) fail("ERR_DECERR not logged once per transaction");
  if (count_errors(ERR_BURST) != burst) fail("ERR_BURST not logged once per transaction");
  if (count_errors(ERR_WLAST) != wlast) fail("ERR_WLAST not logged once per transaction");
endtask

// ----------------------------------------------------------------------------
// ops: line operations, masks and attributes of single transactions
// ----------------------------------------------------------------------------

// Issue one transaction alone and compare the ops of its line requests
task automatic op_case(hly_axi_txn txn, hly_op_e op, int lines, string what);
  job_t job;
  xbar_seen.delete();
  job = issue(txn, 2'b00, what);
  wait_txn(txn, what);
  @(posedge clk);
  if (xbar_seen.size() != lines) begin
    fail($sformatf("%s: %0d line requests, expected %0d", what, xbar_seen.size(), lines));
  end
  foreach (xbar_seen[i]) begin
    if (xbar_seen[i].op != op) begin
      fail($sformatf(
           "%s: request %0d op %s, expected %s", what, i, xbar_seen[i].op.name(), op.name()));
    end
  end
endtask

// A wrap over several lines in a discard window: each line it covers whole
// is consumed by one request, and the line it starts and ends in mid-line
// is read only in part, so never consumed
task automatic wrap_case(hly_axi_txn txn, string what);
  job_t job;
  la_t  split;
  la_t  first;
  int   total;
  int   whole [la_t];
  int   parts;
  total = (int'(txn.len) + 1) << txn.size;
  split = la_t'(xlate(txn.addr) >> 6);
  first = la_t'(xlate(txn.addr & ~addr_t'(total - 1)) >> 6);
  xbar_seen.delete();
  job = issue(txn, 2'b00, what);
  wait_txn(txn, what);
  @(posedge clk);
  parts = 0;
  foreach (xbar_seen[i]) begin
    if (xbar_seen[i].la == split && txn.addr[5:0] != 0) begin
      parts++;
      if (xbar_seen[i].op != OP_READ) begin
        fail($sformatf("%s: part of line 0x%0h sent as %s", what, split, xbar_seen[i].op.name()));
      end
    end else begin
      if (whole.exists(xbar_seen[i].la)) whole[xbar_seen[i].la]++;
      else whole[xbar_seen[i].la] = 1;
      if (xbar_seen[i].op != OP_CONSUME) begin
        fail($sformatf(
             "%s: whole line 0x%0h sent as %s", what, xbar_seen[i].la, xbar_seen[i].op.name()));
      end
    end
  end
  for (int line = 0; line < total / 64; line++) begin
    if (first + la_t'(line) == split && txn.addr[5:0] != 0) continue;
    if (!whole.exists(first + la_t'(line)) || whole[first+la_t'(line)] != 1)
      fail($sformatf("%s: line %0d of the wrap not requested exactly once", what, line));
  end
  if (whole.size() != total / 64 - (txn.addr[5:0] != 0))
    fail($sformatf("%s: %0d whole lines requested", what, whole.size()));
  if (txn.addr[5:0] != 0 && parts == 0) fail($sformatf("%s: split line not requested", what));
endtask

function automatic hly_axi_txn one(bit write, addr_t addr, int len, int size, logic [1:0] burst);
  return make_burst(write, addr, 8'(len), 3'(size), burst, 6'(pick(0, 7)));
endfunction

task automatic test_ops();
  hly_axi_txn txn;
  addr_t base;
  u_host.set_backpressure(80, 80);

  // Whole-line reads consume in discard windows, other reads are plain
  base = page(W_DISCARD, 1);
  op_case(one(0, base + 'h000, 1, 5, BURST_INCR), OP_CONSUME, 1, "discard line");
  op_case(one(0, base + 'h040, 3, 5, BURST_INCR), OP_CONSUME, 2, "discard two lines");
  op_case(one(0, base + 'h0C0, 7, 3, BURST_INCR), OP_CONSUME, 1, "discard narrow line");
  op_case(one(0, base + 'h120, 1, 5, BURST_WRAP), OP_CONSUME, 1, "discard wrapping line");
  op_case(one(0, base + 'h180, 0, 5, BURST_INCR), OP_READ, 1, "discard half line");
  op_case(one(0, base + 'h1E0, 1, 5, BURST_INCR), OP_READ, 2, "discard straddling read");
  op_case(one(0, base + 'h240, 1, 5, BURST_FIXED), OP_READ, 2, "discard fixed read");
  wrap_case(one(0, base + 'h2A0, 3, 5, BURST_WRAP), "discard wrap from mid-line");
  wrap_case(one(0, base + 'h300, 3, 5, BURST_WRAP), "discard wrap from a line start");
  wrap_case(one(0, base + 'h4A0, 15, 5, BURST_WRAP), "discard long wrap from mid-line");
  wrap_case(one(0, base + 'h610, 15, 4, BURST_WRAP), "discard narrow wrap from mid-line");
  op_case(one(0, page(W_RING, 1), 1, 5, BURST_INCR), OP_CONSUME, 1, "ring line");
  op_case(one(0, page(W_OVERWRITE, 1), 1, 5, BURST_INCR), OP_READ, 1, "overwrite ring line");
  op_case(one(0, page(W_NORMAL, 1), 1, 5, BURST_INCR), OP_READ, 1, "normal line");

  // Bypass reads and writes
  op_case(one(1, page(W_BYPASS, 1), 3, 5, BURST_INCR), OP_BYP_WRITE, 2, "bypass write");
  op_case(one(0, page(W_BYPASS, 1), 3, 5, BURST_INCR), OP_BYP_READ, 2, "bypass read");

  // Write masks: a full line is one whole-mask request, FIXED beats are
  // one request each, and strobes shape the mask
  op_case(one(1, page(W_NORMAL, 2), 1, 5, BURST_INCR), OP_WRITE, 1, "full-line write");
  if (xbar_seen.size() == 1 && xbar_seen[0].mask != '1) fail("full-line write mask not whole");
  op_case(one(1, page(W_NORMAL, 2) + 'h40, 2, 5, BURST_FIXED), OP_WRITE, 3, "fixed write");
  txn = one(1, page(W_NORMAL, 2) + 'h80, 1, 5, BURST_INCR);
  txn.wstrb[0] = 32'h0000_FF0F;
  txn.wstrb[1] = 32'h8000_0001;
  op_case(txn, OP_WRITE, 1, "strobed write");
  if (xbar_seen.size() == 1 && xbar_seen[0].mask != 64'h8000_0001_0000_FF0F) begin
    fail($sformatf("strobed write mask 0x%016h", xbar_seen[0].mask));
  end
  txn = one(1, page(W_NORMAL, 2) + 'hC3, 4, 0, BURST_INCR);
  op_case(txn, OP_WRITE, 1, "byte write");
  if (xbar_seen.size() == 1 && xbar_seen[0].mask != 64'h0000_0000_0000_00F8) begin
    fail($sformatf("byte write mask 0x%016h", xbar_seen[0].mask));
  end
  drain(10_000, "op cases");

  // AxUSER against each window's default hint, part and ISO bit
  for (int user = 0; user < 4; user++) begin
    int windows[3] = '{W_NORMAL, W_ISO, W_BYPASS};
    expect_user = user;
    foreach (windows[i]) begin
      txn = one(1, page(windows[i], 3 + user), 1, 5, BURST_INCR);
      txn.user = 2'(user);
      op_case(txn, windows[i] == W_BYPASS ? OP_BYP_WRITE : OP_WRITE, 1, $sformatf(
              "write with AxUSER %0d", user));
      txn = one(0, page(windows[i], 3 + user), 0, 5, BURST_INCR);
      txn.user = 2'(user);
      op_case(txn, windows[i] == W_BYPASS ? OP_BYP_READ : OP_READ, 1, $sformatf(
              "read with AxUSER %0d", user));
    end
  end
  expect_user = -1;
  drain(10_000, "hint cases");
endtask

// ----------------------------------------------------------------------------
// uncached: pieces, stream order, held write data and errors
// ----------------------------------------------------------------------------

// Pieces of an INCR or FIXED transaction: beats grouped by 64-byte block
function automatic void expected_pieces(hly_axi_txn txn, ref hly_unc_req_t pieces[$]);
  hly_unc_req_t piece;
  addr_t address;
  pieces.delete();
  for (int beat = 0; beat <= int'(txn.len); beat++) begin
    address = beat_addr(txn.addr, txn.len, txn.size, txn.burst, beat);
    if (pieces.size() == 0 || txn.burst == BURST_FIXED || pieces[$].addr[PA_W-1:6] != xlate(
            address
        ) >> 6) begin
      piece = '0;
      piece.write = txn.write;
      piece.addr = xlate(address);
      piece.size = txn.size;
      piece.len = '1;
      pieces.push_back(piece);
    end
    pieces[$].len++;
    if (txn.write) begin
      for (int lane = 0; lane < STRB_W; lane++) begin
        addr_t byte_addr = lane_addr(txn, beat, lane);
        if (byte_addr != '1 && txn.wstrb[beat][lane]) begin
          pieces[$].strb[byte_addr[5:0]] = 1'b1;
          pieces[$].data[8*byte_addr[5:0]+:8] = txn.wdata[beat][8*lane+:8];
        end
      end
    end
  end
endfunction

task automatic piece_case(hly_axi_txn txn, string what);
  hly_unc_req_t pieces[$];
  expected_pieces(txn, pieces);
  unc_seen.delete();
  void'(issue(txn, 2'b00, what));
  wait_txn(txn, what);
  @(posedge clk);
  if (unc_seen.size() != pieces.size()) begin
    fail($sformatf("%s: %0d pieces, expected %0d", what, unc_seen.size(), pieces.size()));
    return;
  end
  foreach (pieces[i]) begin
    if (unc_seen[i].write !== pieces[i].write || unc_seen[i].addr !== pieces[i].addr ||
        unc_seen[i].size !== pieces[i].size || unc_seen[i].len !== pieces[i].len ||
        txn.write && unc_seen[i].strb !== pieces[i].strb) begin
      fail($sformatf(
           "%s: piece %0d is addr 0x%010h size %0d len %0d strb 0x%016h, expected 0x%010h %0d %0d 0x%016h",
           what,
           i,
           unc_seen[i].addr,
           unc_seen[i].size,
           unc_seen[i].len,
           unc_seen[i].strb,
           pieces[i].addr,
           pieces[i].size,
           pieces[i].len,
           pieces[i].strb
           ));
    end
    if (txn.write) begin
      for (int lane = 0; lane < 64; lane++) begin
        if (pieces[i].strb[lane] && unc_seen[i].data[8*lane+:8] !== pieces[i].data[8*lane+:8]) begin
          fail($sformatf(
               "%s: piece %0d byte %0d data 0x%02h, expected 0x%02h",
               what,
               i,
               lane,
               unc_seen[i].data[8*lane+:8],
               pieces[i].data[8*lane+:8]
               ));
          break;
        end
      end
    end
  end
endtask

// Accesses issued one after another, each once the previous has its place in
// the stream, so that every read's data is known when it is issued
task automatic stream_chain(int count, int first_page);
  for (int i = 0; i < count; i++) begin
    hly_axi_txn txn;
    bit write = pick(0, 1);
    txn = page_burst(write, W_UNCACHED, first_page + pick(0, 1));
    if (txn.burst == BURST_INCR && txn.len > 11) txn.len = 8'(pick(0, 11));
    if (write) begin
      txn = dt_resize(txn);
      void'(issue(txn, 2'b00, $sformatf("stream write %0d", i)));
      while (txn.w_sent < txn.wdata.size()) @(posedge clk);
      apply_write(txn);
      jobs[$].applied = 1'b1;
      jobs[$].check_memory = 1'b0;
    end else begin
      void'(issue(txn, 2'b00, $sformatf("stream read %0d", i)));
      while (txn.t_addr == 0) @(posedge clk);
    end
    repeat (pick(0, 3)) @(posedge clk);
  end
  drain(100_000, "stream chain");
endtask

// Rebuild the W beats of a burst whose length was cut
function automatic hly_axi_txn dt_resize(hly_axi_txn txn);
  hly_axi_txn sized;
  sized = make_burst(1'b1, txn.addr, txn.len, txn.size, txn.burst, txn.id);
  foreach (sized.wstrb[beat]) if (pick(0, 99) < 30) sized.wstrb[beat] &= STRB_W'($urandom);
  return sized;
endfunction

// AW, then AR, and the W data only after the read data is back
task automatic dma_copy(addr_t source, addr_t destination, int len, int size, string what);
  hly_axi_txn writer;
  hly_axi_txn reader;
  job_t read_job;
  writer = make_burst(1'b1, destination, 8'(len), 3'(size), BURST_INCR, 6'd9);
  writer.w_delay = 1_000_000;
  reader = make_burst(1'b0, source, 8'(len), 3'(size), BURST_INCR, 6'd9);
  void'(issue(writer, 2'b00, {what, " write"}));
  while (writer.t_addr == 0) @(posedge clk);
  read_job = issue(reader, 2'b00, {what, " read"});
  wait_txn(reader, {what, " read with the write's data held"}, 5000);
  if (writer.w_sent != 0) fail($sformatf("%s: W data left before the read finished", what));
  foreach (reader.rdata[beat]) writer.wdata[beat] = reader.rdata[beat];
  u_host.w_hold = 0;
  wait_txn(writer, {what, " write"});
endtask

task automatic test_uncached();
  hly_axi_txn txn;
  u_host.set_backpressure(70, 70);

  // Pieces of single transactions
  piece_case(one(1, page(W_UNCACHED, 0) + 'h020, 3, 5, BURST_INCR), "write over three blocks");
  piece_case(one(0, page(W_UNCACHED, 0) + 'h020, 3, 5, BURST_INCR), "read over three blocks");
  piece_case(one(1, page(W_UNCACHED, 0) + 'h13C, 20, 2, BURST_INCR), "narrow write");
  piece_case(one(0, page(W_UNCACHED, 0) + 'h13C, 20, 2, BURST_INCR), "narrow read");
  piece_case(one(1, page(W_UNCACHED, 0) + 'h20B, 2, 5, BURST_INCR), "unaligned write");
  piece_case(one(0, page(W_UNCACHED, 0) + 'h20B, 2, 5, BURST_INCR), "unaligned read");
  piece_case(one(1, page(W_UNCACHED, 0) + 'h308, 3, 3, BURST_FIXED), "fixed write");
  piece_case(one(0, page(W_UNCACHED, 0) + 'h308, 3, 3, BURST_FIXED), "fixed read");
  txn = one(1, page(W_UNCACHED, 0) + 'h400, 63, 0, BURST_INCR);
  foreach (txn.wstrb[beat]) if (beat % 3 == 0) txn.wstrb[beat] = '0;
  piece_case(txn, "byte write with gaps");
  piece_case(one(0, page(W_UNCACHED, 0) + 'h400, 63, 0, BURST_INCR), "byte read");
  drain(10_000, "piece cases");

  // Stream order under backpressure on both stand-ins
  unc_ready_pct = 30;
  void'($value$plusargs("UNC_READY=%d", unc_ready_pct));
  void'($value$plusargs("UNC_DELAY_MIN=%d", unc_delay_min));
  void'($value$plusargs("UNC_DELAY_MAX=%d", unc_delay_max));
  if ($test$plusargs("SLOW_R")) u_host.set_backpressure(15, 50);
  stream_chain(150, 10);

  // Copies whose write data waits on their read
  unc_ready_pct = 70;
  dma_copy(page(W_UNCACHED, 20), page(W_UNCACHED, 21), 1, 5, "line copy");
  dma_copy(page(W_UNCACHED, 20) + 'h30, page(W_UNCACHED, 21) + 'h30, 9, 3, "narrow copy");
  dma_copy(page(W_UNCACHED, 20) + 'h100, page(W_UNCACHED, 21) + 'h100, 7, 5, "four-line copy");
  drain(10_000, "copies");

  // Piece errors: each read beat carries its piece's response, and BRESP is
  // the worst of the write's pieces
  unc_err_line[xlate(page(W_UNCACHED, 30)+'h040)>>6] = 2'b10;
  unc_err_line[xlate(page(W_UNCACHED, 30)+'h080)>>6] = 2'b11;
  void'(issue(one(0, page(W_UNCACHED, 30), 5, 5, BURST_INCR), 2'b00, "read over error pieces"));
  drain(10_000, "read over error pieces");
  txn = one(1, page(W_UNCACHED, 30) + 'h020, 1, 5, BURST_INCR);
  void'(issue(txn, 2'b10, "write over an SLVERR piece"));
  jobs[$].check_memory = 1'b0;
  txn = one(1, page(W_UNCACHED, 30) + 'h060, 1, 5, BURST_INCR);
  void'(issue(txn, 2'b11, "write over SLVERR and DECERR pieces"));
  jobs[$].check_memory = 1'b0;
  drain(10_000, "piece errors");
  $display("uncached: logged %0d ERR_MEM_RD, %0d ERR_MEM_WR", count_errors(ERR_MEM_RD),
           count_errors(ERR_MEM_WR));
endtask

// ----------------------------------------------------------------------------
// rob: the reorder buffer held full by slow line responses
// ----------------------------------------------------------------------------

task automatic test_rob();
  xbar_delay_min = 150;
  xbar_delay_max = 400;
  u_host.set_outstanding(64, 16);
  u_host.set_backpressure(100, 100);
  for (int i = 0; i < 80; i++) begin
    hly_axi_txn txn;
    txn = one(0, page(W_NORMAL, 200 + i % 8) + addr_t'(i / 8) * 128, 3, 5, BURST_INCR);
    void'(issue(txn, 2'b00, $sformatf("two-line read %0d", i)));
  end
  for (int i = 0; i < 16; i++) void'(issue(page_burst(1'b1, W_NORMAL, 220 + i), 2'b00, "write"));
  drain(100_000, "full reorder buffer");
  if (reads_open_max != int'(ROB_LINES)) begin
    fail($sformatf(
         "at most %0d read lines open, expected the reorder buffer's %0d", reads_open_max, ROB_LINES
         ));
  end

  // Again with R held back, so that the buffer fills behind the host
  xbar_delay_min = 2;
  xbar_delay_max = 60;
  u_host.set_backpressure(10, 50);
  for (int i = 0; i < 60; i++) begin
    wait_room(16);
    void'(issue(page_burst(1'b0, W_NORMAL, 200 + i % 8), 2'b00, $sformatf("read %0d", i)));
  end
  drain(100_000, "slow R");
endtask

// ----------------------------------------------------------------------------
// reset: reset in mid-traffic, then an access in the first cycle after it
// ----------------------------------------------------------------------------

task automatic test_reset();
  hly_axi_txn first_read;
  hly_axi_txn first_write;
  job_t read_job;
  job_t write_job;
  u_host.set_backpressure(60, 60);
  u_host.set_outstanding(32, 32);
  u_host.set_late_w(20, 20);
  for (int round = 0; round < 3; round++) begin
    int windows[4] = '{W_NORMAL, W_BYPASS, W_ISO, W_UNCACHED};
    longint done_before;

    // Traffic in pages of this round only, cut by the reset
    done_before = u_host.reads_done + u_host.writes_done;
    for (int i = 0; i < 60; i++) begin
      int w = windows[i%4];
      void'(issue(page_burst(pick(0, 1), w, 80 * round + i), 2'b00, "traffic"));
    end
    while (u_host.reads_done + u_host.writes_done < done_before + 5 + 10 * round) @(posedge clk);
    $display("reset round %0d at cycle %0d, %0d transactions open", round, cycle, u_host.pending());
    if (u_host.reads_open + u_host.writes_open == 0) fail("no transaction open at the reset");
    rst_n  <= 1'b0;
    enable <= 1'b0;
    @(posedge clk);
    u_host.flush();
    jobs.delete();
    xbar_seen.delete();
    unc_seen.delete();
    repeat (2 + round) @(posedge clk);

    // Pages 250 and up were never touched, so their reads are known
    first_read  = one(0, page(W_NORMAL, 250 + round), 3, 5, BURST_INCR);
    first_write = one(1, page(W_UNCACHED, 250 + round), 1, 5, BURST_INCR);
    u_host.set_late_w(0, 0);
    read_job  = issue(first_read, 2'b00, "first-cycle read");
    write_job = issue(first_write, 2'b00, "first-cycle write");
    @(negedge clk);
    force u_host.i_rst_n = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    release u_host.i_rst_n;
    if (!arvalid || !awvalid) fail("first-cycle AR and AW not presented");

    // Held while the unit is not enabled
    repeat (20 + 10 * round) @(posedge clk);
    if (first_read.t_addr != 0 || first_write.t_addr != 0) begin
      fail("first-cycle access accepted while the unit was not enabled");
    end
    enable <= 1'b1;
    wait_txn(first_read, "first-cycle read");
    wait_txn(first_write, "first-cycle write");
    drain(20_000, "after reset");
    u_host.set_late_w(20, 20);

    // Read back of the first write
    void'(issue(
        one(
            0, page(W_UNCACHED, 250 + round), 1, 5, BURST_INCR
        ),
        2'b00,
        "read of the first-cycle write"
    ));
    drain(20_000, "read back after reset");
  end
endtask

// ----------------------------------------------------------------------------
// commit: transactions of changed windows wait, those in flight hold the swap
// ----------------------------------------------------------------------------

longint swap_cycle = -1;
hly_axi_txn in_flight[$];

// First line request into each watched page, or -1
addr_t  watch_pages[$];
longint watch_first[$];

always @(posedge clk) begin
  if (rst_n && req_valid && req_ready) begin
    foreach (watch_pages[i]) begin
      if (req.la[LA_W-1:6] == xlate(watch_pages[i]) >> 12 && watch_first[i] < 0) begin
        watch_first[i] = cycle;
      end
    end
  end
end

// The swap of the registers: when no source is busy in a changed window
always @(posedge clk) begin
  if (rst_n && commit_pending && (win_busy & win_changed) == '0) begin
    foreach (in_flight[i]) begin
      if (!in_flight[i].done) begin
        fail($sformatf("window busy mask clear with %s in flight", in_flight[i].describe()));
      end
    end
    win_active <= win_shadow;
    win_changed <= '0;
    commit_pending <= 1'b0;
    swap_cycle = cycle;
  end
end

task automatic test_commit();
  hly_axi_txn waiting[$];
  hly_axi_txn passing[$];
  hly_axi_txn txn;
  longint start;
  u_host.set_backpressure(80, 80);
  u_host.set_outstanding(16, 16);
  xbar_delay_min = 200;
  xbar_delay_max = 300;

  // Accepted before the commit, slow to finish
  for (int i = 0; i < 4; i++) begin
    txn = page_burst(i % 2, W_NORMAL, i);
    void'(issue(txn, 2'b00, $sformatf("in flight %0d", i)));
    in_flight.push_back(txn);
  end
  foreach (in_flight[i]) while (in_flight[i].t_addr == 0) @(posedge clk);
  @(posedge clk);
  if (!win_busy[W_NORMAL]) fail("window busy mask clear with transactions in flight");

  // Window 0 changes its partition and window 7 appears
  win_shadow[W_NORMAL].part <= 3'd5;
  win_shadow[W_LATE] <= make_window(W_LATE, 1, MODE_NORMAL, 0, 2, 0, 0, 0);
  win_changed <= (WINDOWS'(1) << W_NORMAL) | (WINDOWS'(1) << W_LATE);
  commit_pending <= 1'b1;
  swap_cycle = -1;

  // Both changed windows wait. An AXI channel is in order, so only what is
  // ahead of a waiting transaction or on the other channel can pass it.
  passing.push_back(page_burst(1'b0, W_BYPASS, 10));
  passing.push_back(page_burst(1'b1, W_UNCACHED, 11));
  waiting.push_back(page_burst(1'b0, W_NORMAL, 12));
  waiting.push_back(page_burst(1'b0, W_LATE, 13));
  passing.push_back(page_burst(1'b1, W_BYPASS, 14));
  waiting.push_back(page_burst(1'b1, W_LATE, 15));
  foreach (waiting[i]) begin
    watch_pages.push_back(waiting[i].addr & ~addr_t'(4095));
    watch_first.push_back(-1);
  end
  foreach (passing[i]) void'(issue(passing[i], 2'b00, $sformatf("passing %0d", i)));
  foreach (waiting[i]) void'(issue(waiting[i], 2'b00, $sformatf("waiting %0d", i)));
  start = cycle;
  while (swap_cycle < 0 && cycle - start < 20_000) @(posedge clk);
  if (swap_cycle < 0) fail("no swap: the window busy mask never cleared");
  foreach (in_flight[i]) begin
    if (!in_flight[i].done) fail($sformatf("swap before %s finished", in_flight[i].describe()));
  end

  foreach (waiting[i]) begin
    if (waiting[i].t_addr != 0 && waiting[i].t_addr <= swap_cycle) begin
      fail($sformatf(
           "%s accepted at %0d, before the swap at %0d",
           waiting[i].describe(),
           waiting[i].t_addr,
           swap_cycle
           ));
    end
  end
  drain(50_000, "commit");
  foreach (waiting[i]) begin
    if (watch_first[i] < 0) begin
      fail($sformatf("%s sent no line request", waiting[i].describe()));
    end else if (watch_first[i] <= swap_cycle + 1) begin
      fail($sformatf(
           "%s requested at %0d, before the swap at %0d",
           waiting[i].describe(),
           watch_first[i],
           swap_cycle
           ));
    end
  end
  watch_pages.delete();
  watch_first.delete();
  foreach (passing[i]) begin
    if (passing[i].t_addr > swap_cycle) begin
      fail($sformatf("%s of an unchanged window waited for the swap", passing[i].describe()));
    end
  end
  if (win_busy != '0) fail($sformatf("window busy mask 0x%04h with nothing in flight", win_busy));
  $display("commit: swap at %0d", swap_cycle);
endtask

// ----------------------------------------------------------------------------
// commit_register: addresses in the input register when a commit starts
// ----------------------------------------------------------------------------

// With line requests stalled, four reads of an unchanged window fill the read
// path and two reads of the changed window stay in the input register. Those
// two were taken before the commit, so they hold the swap and decode under the
// old table. A third read of the changed window, issued after the commit
// started, waits at the port for the swap.
task automatic test_commit_register();
  hly_axi_txn ahead[$];
  hly_axi_txn held[$];
  hly_axi_txn late;
  longint start;
  bit full;

  u_host.set_outstanding(16, 16);
  xbar_delay_min = 20;
  xbar_delay_max = 40;
  xbar_ready_pct = 0;
  repeat (2) @(posedge clk);

  for (int i = 0; i < 4; i++) ahead.push_back(page_burst(1'b0, W_BYPASS, 20 + i));
  for (int i = 0; i < 2; i++) held.push_back(page_burst(1'b0, W_NORMAL, 20 + i));
  foreach (ahead[i]) void'(issue(ahead[i], 2'b00, $sformatf("ahead %0d", i)));
  foreach (held[i]) void'(issue(held[i], 2'b00, $sformatf("held %0d", i)));
  foreach (held[i]) while (held[i].t_addr == 0) @(posedge clk);
  repeat (4) @(posedge clk);
  full = !arready;
  if (!full) fail("the read input register is not full with line requests stalled");
  if (!win_busy[W_NORMAL]) fail("reads in the input register left their window idle");

  foreach (held[i]) in_flight.push_back(held[i]);
  win_shadow[W_NORMAL].part <= 3'd6;
  win_changed <= WINDOWS'(1) << W_NORMAL;
  commit_pending <= 1'b1;
  swap_cycle = -1;
  repeat (20) @(posedge clk);
  if (swap_cycle >= 0) fail($sformatf("swap at %0d over reads in the input register", swap_cycle));

  late = page_burst(1'b0, W_NORMAL, 30);
  watch_pages.push_back(late.addr & ~addr_t'(4095));
  watch_first.push_back(-1);
  void'(issue(late, 2'b00, "late read"));
  repeat (20) @(posedge clk);
  xbar_ready_pct = 80;

  start = cycle;
  while (swap_cycle < 0 && cycle - start < 20_000) @(posedge clk);
  if (swap_cycle < 0) fail("no swap: the window busy mask never cleared");
  foreach (in_flight[i]) begin
    if (!in_flight[i].done) fail($sformatf("swap before %s finished", in_flight[i].describe()));
  end
  if (late.t_addr != 0 && late.t_addr <= swap_cycle) begin
    fail($sformatf("the late read was taken at %0d, before the swap at %0d", late.t_addr, swap_cycle));
  end
  drain(50_000, "commit_register");
  if (watch_first[0] < 0) fail("the late read sent no line request");
  else if (watch_first[0] <= swap_cycle + 1) begin
    fail($sformatf("the late read requested at %0d, before the swap at %0d", watch_first[0], swap_cycle));
  end
  watch_pages.delete();
  watch_first.delete();
  in_flight.delete();
  if (win_busy != '0) fail($sformatf("window busy mask 0x%04h with nothing in flight", win_busy));
  $display("commit_register: swap at %0d", swap_cycle);
endtask

// ----------------------------------------------------------------------------
// bw_hold: requests to a slice at its held-fill cap and read pieces of a held
// partition wait, with everything behind them in their stream
// ----------------------------------------------------------------------------

localparam int unsigned TB_SB = $clog2(FULL_SLICES);
localparam int unsigned TB_XB = $clog2(FULL_SETS);

// Slice of a line, written apart from the package's function: the tag is cut
// into SB-bit pieces and their XOR taken with the line's low SB bits
function automatic int tb_slice(la_t la);
  la_t tag;
  int unsigned fold;
  tag  = la >> (TB_SB + TB_XB);
  fold = 0;
  while (tag != '0) begin
    fold ^= int'(tag) & ((1 << TB_SB) - 1);
    tag >>= TB_SB;
  end
  return int'((int'(la) & ((1 << TB_SB) - 1)) ^ fold);
endfunction

// Lines worked by hand at SB 3 and XB 9, where LA bit 12 + i is tag bit i and
// folds into slice bit i mod 3
localparam int TB_HASH_CASES = 13;
localparam la_t TB_HASH_LA[TB_HASH_CASES] = '{
    34'h0_0000_0000,
    34'h0_0000_0005,
    34'h0_0000_0FF8,
    34'h0_0000_1000,
    34'h0_0000_1005,
    34'h0_0000_2000,
    34'h0_0000_7000,
    34'h0_0000_8000,
    34'h0_0000_9000,
    34'h1_0000_0000,
    34'h2_0000_0000,
    34'h3_FFFF_FFFF,
    34'h0_48D1_59E2
};
localparam int TB_HASH_SLICE[TB_HASH_CASES] = '{0, 5, 0, 1, 4, 2, 7, 1, 0, 4, 1, 1, 7};

// Requests seen while a hold is set
int unsigned capped_seen;
int unsigned late_lines_seen;
int unsigned early_lines_seen;
int unsigned pieces_while_held;
bit          watch_holds;
la_t         read_first_la;
int          read_block_line;

always @(posedge clk) begin
  if (rst_n && watch_holds && req_valid && req_ready) begin
    if (at_cap[tb_slice(req.la)][req.part]) capped_seen++;
    if (read_block_line >= 0 && req.op == OP_READ && req.la >= read_first_la + la_t'(read_block_line) &&
        req.la < read_first_la + la_t'(64)) begin
      late_lines_seen++;
    end
    if (read_block_line >= 0 && req.op == OP_READ && req.la >= read_first_la &&
        req.la < read_first_la + la_t'(read_block_line)) begin
      early_lines_seen++;
    end
  end
  if (rst_n && watch_holds && unc_valid && unc_ready && rd_hold[unc.part]) pieces_while_held++;
end

task automatic test_bw_hold();
  hly_axi_txn read;
  hly_axi_txn write;
  hly_axi_txn capped_write;
  hly_axi_txn unc_read;
  hly_axi_txn unc_write;
  addr_t read_page;
  addr_t write_addr;
  int slice;
  longint start;

  // Slice function against the hand-worked lines
  if (TB_SB != 3 || TB_XB != 9) begin
    fail($sformatf("hand-worked slices need SB 3 and XB 9, not %0d and %0d", TB_SB, TB_XB));
  end
  for (int i = 0; i < TB_HASH_CASES; i++) begin
    if (tb_slice(TB_HASH_LA[i]) != TB_HASH_SLICE[i]) begin
      fail($sformatf("slice of line %h is %0d, worked by hand as %0d", TB_HASH_LA[i],
                     tb_slice(TB_HASH_LA[i]), TB_HASH_SLICE[i]));
    end
  end

  u_host.set_outstanding(16, 16);
  xbar_delay_min = 4;
  xbar_delay_max = 12;
  watch_holds = 1'b1;
  read_block_line = -1;

  // A 4 KiB read of the normal window covers every slice. Its line 5 is capped,
  // so lines 0 to 4 go and the rest wait. Pages 64 to 127 have a tag whose
  // fold is not zero, so a slice function without the fold fails here.
  read_page = page(W_NORMAL, 104);
  read_first_la = la_t'(xlate(read_page) >> 6);
  slice = tb_slice(read_first_la + la_t'(5));
  read_block_line = 5;
  for (int line = 0; line < 5; line++) begin
    if (tb_slice(read_first_la + la_t'(line)) == slice) read_block_line = line;
  end
  at_cap <= '0;
  for (int s = 0; s < FULL_SLICES; s++) at_cap[s] <= ~(PARTS'(1) << win_active[W_NORMAL].part);
  at_cap[slice][win_active[W_NORMAL].part] <= 1'b1;
  repeat (2) @(posedge clk);
  read = make_burst(1'b0, read_page, 8'd127, 3'd5, BURST_INCR, 6'd4);
  void'(issue(read, 2'b00, "capped read"));

  // A write of another slice goes past the held read
  write_addr = page(W_NORMAL, 105);
  while (tb_slice(la_t'(xlate(write_addr) >> 6)) == slice) write_addr += 64;
  write = make_burst(1'b1, write_addr, 8'd1, 3'd5, BURST_INCR, 6'd5);
  void'(issue(write, 2'b00, "write beside the capped read"));
  start = cycle;
  while (!write.done && cycle - start < 2000) @(posedge clk);
  if (!write.done) fail("a write of another slice waited behind the capped read");

  // A write of the capped slice waits too
  write_addr = page(W_NORMAL, 106);
  while (tb_slice(la_t'(xlate(write_addr) >> 6)) != slice) write_addr += 64;
  capped_write = make_burst(1'b1, write_addr, 8'd1, 3'd5, BURST_INCR, 6'd5);
  void'(issue(capped_write, 2'b00, "capped write"));
  repeat (200) @(posedge clk);
  if (capped_write.done) fail("the capped write completed while its slice was at the cap");
  if (read.done) fail("the capped read completed while its slice was at the cap");
  if (capped_seen != 0) fail($sformatf("%0d line requests sent to a capped slice", capped_seen));
  if (late_lines_seen != 0) begin
    fail($sformatf("%0d read lines sent from line %0d on, behind the capped one", late_lines_seen,
                   read_block_line));
  end
  if (early_lines_seen != read_block_line) begin
    fail($sformatf("%0d of the %0d read lines ahead of the capped one were sent", early_lines_seen,
                   read_block_line));
  end
  at_cap <= '0;
  drain(20_000, "capped read");

  // An uncached read of a held partition holds the write behind it, while
  // holds of the other partitions hold nothing
  rd_hold <= ~(PARTS'(1) << win_active[W_UNCACHED].part);
  unc_read = make_burst(1'b0, page(W_UNCACHED, 3), 8'd3, 3'd5, BURST_INCR, 6'd6);
  void'(issue(unc_read, 2'b00, "uncached read of an open partition"));
  drain(20_000, "uncached read of an open partition");
  rd_hold <= PARTS'(1) << win_active[W_UNCACHED].part;
  unc_read = make_burst(1'b0, page(W_UNCACHED, 4), 8'd3, 3'd5, BURST_INCR, 6'd6);
  void'(issue(unc_read, 2'b00, "held uncached read"));
  while (unc_read.t_addr == 0) @(posedge clk);
  unc_write = make_burst(1'b1, page(W_UNCACHED, 5), 8'd1, 3'd5, BURST_INCR, 6'd7);
  void'(issue(unc_write, 2'b00, "uncached write behind the held read"));
  start = unc_seen.size();
  repeat (300) @(posedge clk);
  if (unc_seen.size() != start) begin
    fail($sformatf("%0d uncached pieces sent behind a held read piece", unc_seen.size() - start));
  end
  if (unc_write.done) fail("an uncached write passed the held read");
  if (pieces_while_held != 0) fail($sformatf("%0d read pieces sent while held", pieces_while_held));
  rd_hold <= '0;
  drain(20_000, "held uncached read");
  watch_holds = 1'b0;
  $display("bw_hold: read capped from line %0d at slice %0d", read_block_line, slice);
endtask
