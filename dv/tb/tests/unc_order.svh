// ============================================================================
// unc_order.svh : uncached write and read order on one host
// ============================================================================

// Uncached window 1: host MiB 0x005 to translated MiB 0x180
localparam addr_t UNC_HOST_BASE = 40'h00_0050_0000;

// A random uncached burst inside the 4 KiB page `page`, up to three lines long
function automatic hly_axi_txn unc_random_txn(bit write, addr_t page, int id);
  hly_axi_txn txn;
  int size;
  int len;
  int roll;
  logic [1:0] burst;
  addr_t offset;
  roll  = pick(0, 99);
  size  = (pick(0, 99) < 40) ? 5 : pick(0, 5);
  burst = (roll < 15) ? BURST_FIXED : (roll < 75) ? BURST_INCR : BURST_WRAP;
  if (burst == BURST_WRAP) begin
    len = (2 << pick(0, 2)) - 1;
    while (((len + 1) << size) > 128) len = (len + 1) / 2 - 1;
  end else begin
    len = pick(0, 7);
    if (((len + 1) << size) > 192) len = (192 >> size) - 1;
  end
  offset = addr_t'(pick(0, 4096 - ((len + 1) << size))) & ~addr_t'((1 << size) - 1);
  if (burst != BURST_WRAP && pick(0, 99) < 20) offset += addr_t'(pick(0, (1 << size) - 1));
  if (write) txn = dt_write_txn(page + offset, len, size, burst, id, 30);
  else txn = make_burst(1'b0, page + offset, 8'(len), 3'(size), burst, 6'(id));
  return txn;
endfunction

// A read whose expected value is taken now, when it is placed in the stream
class unc_read;
  hly_axi_txn txn;
  dt_expect   expected;
  string      what;
endclass

// One host: a chain of uncached writes and reads of one page. Every access
// is issued only after the previous one has its place in the stream (a read
// when its AR is accepted, a write when its last W beat is taken), so the
// stream order, and with it every read's expected data, is known.
task automatic unc_chain(int h, addr_t page, int count, int max_gap);
  unc_read reads[$];
  hly_axi_txn txn;
  hly_axi_txn writes[$];
  unc_read entry;
  bit write;

  for (int i = 0; i < count; i++) begin
    write = pick(0, 99) < 50;
    txn = unc_random_txn(write, page, pick(0, 3));
    txn.model_on = 1'b0;
    if (write) begin
      host_push(h, txn);
      dt_wait_w_sent(txn, 50_000, $sformatf("host %0d uncached write %0d", h, i));
      dt_apply_write(txn);
      writes.push_back(txn);
    end else begin
      entry = new();
      entry.txn = txn;
      entry.expected = dt_snapshot(txn);
      entry.what = $sformatf("host %0d uncached read %0d", h, i);
      host_push(h, txn);
      dt_wait_accepted(txn, 50_000, entry.what);
      reads.push_back(entry);
    end
    repeat (pick(0, max_gap)) @(posedge clk);
  end
  foreach (writes[i]) begin
    dt_wait_done(writes[i], 100_000, $sformatf("host %0d uncached write", h));
    dt_check_bresp(writes[i], 2'b00, $sformatf("host %0d uncached write", h));
  end
  foreach (reads[i]) begin
    dt_wait_done(reads[i].txn, 100_000, reads[i].what);
    void'(dt_check_read(reads[i].txn, reads[i].expected, 2'b00, reads[i].what));
  end
endtask

// The two orders of a write and a read of the same bytes, back to back
task automatic unc_pair(int h, addr_t addr, int size, int len, bit read_first);
  hly_axi_txn writer;
  hly_axi_txn reader;
  dt_expect expected;
  string what;
  what = $sformatf("host %0d %s at 0x%010h", h, read_first ? "read then write" : "write then read",
                   addr);
  writer = dt_write_txn(addr, len, size, BURST_INCR, 1, 0);
  reader = make_burst(1'b0, addr, 8'(len), 3'(size), BURST_INCR, 6'd2);
  writer.model_on = 1'b0;
  reader.model_on = 1'b0;
  if (read_first) begin
    expected = dt_snapshot(reader);
    host_push(h, reader);
    dt_wait_accepted(reader, 50_000, what);
    host_push(h, writer);
    dt_wait_w_sent(writer, 50_000, what);
    dt_apply_write(writer);
  end else begin
    host_push(h, writer);
    dt_wait_w_sent(writer, 50_000, what);
    dt_apply_write(writer);
    expected = dt_snapshot(reader);
    host_push(h, reader);
  end
  dt_wait_done(writer, 50_000, what);
  dt_wait_done(reader, 50_000, what);
  dt_check_bresp(writer, 2'b00, what);
  if (dt_check_read(reader, expected, 2'b00, what) == 0) begin
    if (reader.t_done < writer.t_done && !read_first) begin
      $display("%s: read data returned before the write's B", what);
    end
  end
endtask

task automatic unc_window();
  dt_set_window(1, win_ctrl(1'b0, 0, 1'b0, 0, 1'b0, 1'b0), 20'h005, 20'h005, 20'h180);
  commit_windows(10_000);
endtask

// Write then read and read then write of the same bytes, one pair at a time
task automatic test_unc_order();
  unc_window();
  for (int pass = 0; pass < 3; pass++) begin
    if (pass == 1) dt_mem_ready(30, 40);
    if (pass == 2) hosts_backpressure(40, 40);
    for (int h = 0; h < HOSTS; h++) begin
      addr_t line = UNC_HOST_BASE + addr_t'(h) * 'h1_0000 + addr_t'(pass) * 'h1000;
      unc_pair(h, line, 5, 1, 1'b0);
      unc_pair(h, line, 5, 1, 1'b1);
      unc_pair(h, line + 'h44, 2, 5, 1'b0);
      unc_pair(h, line + 'h44, 2, 5, 1'b1);
      unc_pair(h, line + 'h7E, 0, 3, 1'b0);
      unc_pair(h, line + 'h7E, 0, 3, 1'b1);
      unc_pair(h, line + 'hA0, 5, 7, 1'b0);
      unc_pair(h, line + 'hA0, 5, 7, 1'b1);
    end
  end
  dt_mem_ready(100, 0);
endtask

// Chains of uncached accesses on all hosts at once, each host in a page of
// its own, with many pieces of one stream in flight
task automatic test_unc_stream();
  int count = 60;
  void'($value$plusargs("UNC_COUNT=%d", count));
  unc_window();
  dt_mem_ready(30, 40);
  hosts_backpressure(50, 50);
  fork
    unc_chain(0, UNC_HOST_BASE + 40'h0_8000, count, 3);
    unc_chain(1, UNC_HOST_BASE + 40'h1_8000, count, 3);
    unc_chain(2, UNC_HOST_BASE + 40'h2_8000, count, 3);
    unc_chain(3, UNC_HOST_BASE + 40'h3_8000, count, 3);
  join
  dt_mem_ready(100, 0);
endtask

initial begin
  if (test_selected("unc_order")) begin
    wait_ready();
    test_unc_order();
    finish_test();
  end
end

initial begin
  if (test_selected("unc_stream")) begin
    wait_ready();
    test_unc_stream();
    finish_test();
  end
end
