// ============================================================================
// target4.svh : working-set hit rate beside a non-temporal stream
// ============================================================================

// Window 0 holds the working set in partition 1, window 1 the stream in
// partition 2. By default the working set takes ways 0 to 11 and the stream
// ways 12 to 15. +WS_MASK and +STREAM_MASK set other masks, and masks that
// overlap leave the non-temporal hint as the only protection of the working
// set. Every other partition has an empty mask.
localparam addr_t T4_WS = 40'h00_0100_0000;
localparam addr_t T4_STREAM = 40'h00_1000_0000;
localparam int T4_WS_PART = 1;
localparam int T4_STREAM_PART = 2;
localparam logic [15:0] T4_WS_MASK = 16'h0FFF;
localparam logic [15:0] T4_STREAM_MASK = 16'hF000;
localparam int T4_PAGE = 4096;

longint t4_stream_issued = 0;
longint t4_stream_pages = 0;
bit t4_stream_busy = 1'b0;

task automatic t4_windows(int stream_mb);
  set_window(0, win_ctrl(1'b1, 0, 1'b0, T4_WS_PART, 1'b0, 1'b0), 20'h010, 20'h010, 20'h110);
  set_window(1, win_ctrl(1'b1, 0, 1'b0, T4_STREAM_PART, 1'b0, 1'b0), 20'h100,
             20'h100 + 20'(stream_mb - 1), 20'h200);
  commit_windows(10_000);
endtask

// Random reads and writes over the working set. With pacing, access i waits
// until the stream has issued its share i/count of the pages.
task automatic t4_ws_host(int h, int count, addr_t bytes, bit paced);
  hly_axi_txn txn;
  for (int i = 0; i < count; i++) begin
    while (host_queued(h) >= 4) @(posedge clk);
    while (paced && t4_stream_busy && longint'(i) * t4_stream_pages > t4_stream_issued * count) begin
      @(posedge clk);
    end
    txn = random_burst(pick(0, 1), T4_WS, T4_WS + bytes - 1, FAULT_NONE);
    txn.user = 2'd1;
    host_push(h, txn);
  end
endtask

// One pass over the working set in 4 KiB reads
task automatic t4_warm(addr_t bytes);
  hly_axi_txn txn;
  for (addr_t offset = 0; offset < bytes; offset += T4_PAGE) begin
    while (host_queued(0) >= 8) @(posedge clk);
    txn = make_burst(1'b0, T4_WS + offset, 8'd127, 3'd5, BURST_INCR, 6'(offset[15:12]));
    txn.user = 2'd1;
    host_push(0, txn);
  end
  hosts_wait_idle(2_000_000);
endtask

// The stream: 4 KiB pages in order, one page in eight written, on hosts 2 and
// 3 taking alternate pages
task automatic t4_stream_host(int h, int stream_mb, logic [1:0] user);
  hly_axi_txn txn;
  longint pages;
  bit write;
  pages = longint'(stream_mb) * 256;
  for (longint page = h - 2; page < pages; page += 2) begin
    while (host_queued(h) >= 8) @(posedge clk);
    write = (page % 8) == 3;
    txn = make_burst(write, T4_STREAM + addr_t'(page) * T4_PAGE, 8'd127, 3'd5, BURST_INCR,
                     6'(page % 16));
    txn.user = user;
    host_push(h, txn);
    t4_stream_issued++;
  end
endtask

// Working-set accesses measured between two snapshots, with or without the
// stream beside them. Returns the working set's hit rate.
task automatic t4_measure(int count, addr_t bytes, int stream_mb, logic [1:0] user, string what,
                          output real hit_pct);
  mc_count_t earlier[MC_PARTS];
  mc_count_t later[MC_PARTS];
  longint start;
  start = cycle;
  mc_snapshot(earlier);
  t4_stream_issued = 0;
  t4_stream_pages  = longint'(stream_mb) * 256;
  t4_stream_busy   = stream_mb != 0;
  fork
    t4_ws_host(0, count / 2, bytes, stream_mb != 0);
    t4_ws_host(1, count - count / 2, bytes, stream_mb != 0);
    if (stream_mb != 0) begin
      fork
        t4_stream_host(2, stream_mb, user);
        t4_stream_host(3, stream_mb, user);
      join
      t4_stream_busy = 1'b0;
    end
  join
  hosts_wait_idle(4_000_000);
  mc_snapshot(later);
  hit_pct = mc_hit_pct(earlier, later, T4_WS_PART);
  $display("%s: working set %0d hits %0d misses, stream %0d hits %0d misses, %0d cycles", what,
           later[T4_WS_PART].hit - earlier[T4_WS_PART].hit,
           later[T4_WS_PART].miss - earlier[T4_WS_PART].miss,
           later[T4_STREAM_PART].hit - earlier[T4_STREAM_PART].hit,
           later[T4_STREAM_PART].miss - earlier[T4_STREAM_PART].miss, cycle - start);
  mc_check_occupancy(later, what);
endtask

task automatic test_target4();
  logic [15:0] masks[MC_PARTS];
  int stream_mb = 16;
  int ws_kb = 1024;
  int accesses = 4000;
  logic [15:0] ws_mask = T4_WS_MASK;
  logic [15:0] stream_mask = T4_STREAM_MASK;
  addr_t ws_bytes;
  real solo_pct;
  real shared_pct;
  real temporal_pct;
  longint start;

  void'($value$plusargs("STREAM_MB=%d", stream_mb));
  void'($value$plusargs("WS_KB=%d", ws_kb));
  void'($value$plusargs("WS_ACCESSES=%d", accesses));
  void'($value$plusargs("WS_MASK=%h", ws_mask));
  void'($value$plusargs("STREAM_MASK=%h", stream_mask));
  ws_bytes = addr_t'(ws_kb) * 1024;
  start = cycle;

  masks = '{default: 16'h0000};
  masks[T4_WS_PART] = ws_mask;
  masks[T4_STREAM_PART] = stream_mask;
  mc_set_masks(masks);
  for (int p = 0; p < MC_PARTS; p++) mc_reach[p] = 0;
  mc_reach[T4_WS_PART] = longint'(ws_bytes / 64);
  mc_reach[T4_STREAM_PART] = longint'(stream_mb) * 16384;
  t4_windows(stream_mb);
  mem_write_checks_on();
  hosts_backpressure(100, 100);
  hosts_gaps(0, 0);
  hosts_late_w(0, 0);
  hosts_outstanding(32, 32);

  // Warm the working set, then run it alone
  t4_warm(ws_bytes);
  t4_measure(accesses, ws_bytes, 0, 2'd2, "warm-up", solo_pct);
  mc_occupancy("after warm-up");
  t4_measure(accesses, ws_bytes, 0, 2'd2, "solo", solo_pct);

  // Beside the stream, non-temporal and then temporal
  t4_measure(accesses, ws_bytes, stream_mb, 2'd2, "shared, non-temporal stream", shared_pct);
  mc_occupancy("after the non-temporal stream");
  t4_measure(accesses, ws_bytes, stream_mb, 2'd1, "shared, temporal stream", temporal_pct);
  mc_occupancy("after the temporal stream");

  $display("target4 masks: working set 0x%04h, stream 0x%04h, %0d ways shared", ws_mask,
           stream_mask, $countones(ws_mask & stream_mask));
  $display("target4_solo_hit_pct=%0.2f", solo_pct);
  $display("target4_shared_hit_pct=%0.2f", shared_pct);
  $display("target4_shared_temporal_hit_pct=%0.2f", temporal_pct);
  $display("target4 took %0d cycles", cycle - start);
  if (shared_pct < solo_pct - 2.0) begin
    tb_fail($sformatf(
            "working-set hit rate %0.2f%% beside the stream, %0.2f%% alone", shared_pct, solo_pct));
  end

  // Dirty data reached memory only through write-backs
  mc_clean_all_check("target4");
endtask

initial begin
  if (test_selected("target4")) begin
    wait_ready();
    test_target4();
    finish_test();
  end
end
