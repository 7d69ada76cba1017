// ============================================================================
// unc_dma_copy.svh : uncached copy whose W data waits for its read
// ============================================================================

// Let a host send the W data it holds back
function automatic void dma_release_w(int h);
  case (h)
    0: g_host[0].u_host.w_hold = 0;
    1: g_host[1].u_host.w_hold = 0;
    2: g_host[2].u_host.w_hold = 0;
    default: g_host[3].u_host.w_hold = 0;
  endcase
endfunction

// AW to the destination, then AR of the source, and the W data only after the
// read data has arrived. Both bursts have the same shape and byte offset.
task automatic dma_copy(int h, addr_t source, addr_t destination, int len, int size, string tag);
  hly_axi_txn writer;
  hly_axi_txn reader;
  hly_axi_txn check;
  dt_expect expected;
  string what;
  what = $sformatf("host %0d copy %s 0x%010h to 0x%010h", h, tag, source, destination);

  writer = dt_write_txn(destination, len, size, BURST_INCR, 4, 0);
  writer.model_on = 1'b0;
  writer.w_delay = 1_000_000;
  reader = make_burst(1'b0, source, 8'(len), 3'(size), BURST_INCR, 6'd4);
  reader.model_on = 1'b0;
  expected = dt_snapshot(reader);

  host_push(h, writer);
  dt_wait_accepted(writer, 20_000, {what, ", AW"});
  host_push(h, reader);
  dt_wait_done(reader, 20_000, {what, ", read with the write's W data held back"});
  if (writer.w_sent != 0) tb_fail($sformatf("%s: W data left before the read completed", what));
  if (dt_check_read(reader, expected, 2'b00, {what, ", source read"}) != 0) return;

  // Copy the read beats into the write and let them go
  foreach (reader.rdata[beat]) writer.wdata[beat] = reader.rdata[beat];
  dma_release_w(h);
  dt_wait_done(writer, 20_000, {what, ", write"});
  dt_check_bresp(writer, 2'b00, {what, ", write"});
  dt_apply_write(writer);

  // The destination holds the source bytes
  check = make_burst(1'b0, destination, 8'(len), 3'(size), BURST_INCR, 6'd5);
  check.model_on = 1'b0;
  expected = dt_snapshot(check);
  host_push(h, check);
  dt_wait_done(check, 20_000, {what, ", destination read"});
  void'(dt_check_read(check, expected, 2'b00, {what, ", destination read"}));
  for (int beat = 0; beat <= len && beat < check.rdata.size(); beat++) begin
    bit [STRB_W-1:0] lanes;
    lanes = beat_lanes(beat_addr(destination, 8'(len), 3'(size), BURST_INCR, beat), 3'(size));
    for (int lane = 0; lane < STRB_W; lane++) begin
      if (lanes[lane] && check.rdata[beat][8*lane+:8] !== reader.rdata[beat][8*lane+:8]) begin
        tb_fail($sformatf(
                "%s: destination beat %0d lane %0d differs from the source", what, beat, lane));
        return;
      end
    end
  end
endtask

// Copies on one host: whole lines, two lines, and narrow beats across a line
task automatic dma_host(int h, addr_t area, string tag);
  dma_copy(h, area + 'h000, area + 'h800, 1, 5, {tag, " line"});
  dma_copy(h, area + 'h040, area + 'h840, 3, 5, {tag, " two lines"});
  dma_copy(h, area + 'h138, area + 'h938, 9, 3, {tag, " narrow"});
endtask

task automatic test_unc_dma_copy();
  localparam addr_t HELD_HOST = 40'h00_0010_0000;
  localparam addr_t HELD_XLATED = 40'h00_1010_0000;
  hly_axi_txn held;
  dt_expect held_expected;
  logic [31:0] status;
  longint start;

  dt_set_window(0, win_ctrl(1'b1, 0, 1'b0, 0, 1'b0, 1'b0), 20'h001, 20'h001, 20'h101);
  dt_set_window(1, win_ctrl(1'b0, 0, 1'b0, 0, 1'b0, 1'b0), 20'h005, 20'h005, 20'h180);
  commit_windows(10_000);
  dt_mem_ready(50, 30);

  // Every host at once
  fork
    dma_host(0, 40'h00_0050_0000, "idle");
    dma_host(1, 40'h00_0051_0000, "idle");
    dma_host(2, 40'h00_0052_0000, "idle");
    dma_host(3, 40'h00_0053_0000, "idle");
  join

  // A commit of window 0 held pending by a read whose data memory holds
  g_mem[0].u_mem.set_rd_hold_range(HELD_XLATED, HELD_XLATED + 63);
  g_mem[1].u_mem.set_rd_hold_range(HELD_XLATED, HELD_XLATED + 63);
  held = make_burst(1'b0, HELD_HOST, 8'd1, 3'd5, BURST_INCR, 6'd7);
  held.model_on = 1'b0;
  held_expected = dt_snapshot(held);
  host_push(3, held);
  start = cycle;
  while (g_mem[0].u_mem.get_rd_outstanding() + g_mem[1].u_mem.get_rd_outstanding() == 0) begin
    if (cycle - start > 5000) begin
      tb_fail("the held read never reached memory");
      break;
    end
    @(posedge clk);
  end
  set_window(0, win_ctrl(1'b1, 0, 1'b0, 0, 1'b0, 1'b0), 20'h001, 20'h001, 20'h102);
  reg_write(16'h00C, 32'h1);
  reg_read(16'h008, status);
  if (!status[1]) tb_fail("COMMIT_PENDING not set with a read of the changed window in flight");

  // Copies in the unchanged uncached window complete while the commit waits
  fork
    dma_host(0, 40'h00_0054_0000, "pending");
    dma_host(1, 40'h00_0055_0000, "pending");
    dma_host(2, 40'h00_0056_0000, "pending");
  join
  reg_read(16'h008, status);
  if (!status[1]) tb_fail("COMMIT_PENDING cleared with the held read in flight");
  if (held.done) tb_fail("held read completed while memory held it");

  // Release the read and let the commit finish
  g_mem[0].u_mem.clear_holds();
  g_mem[1].u_mem.clear_holds();
  start = cycle;
  do begin
    reg_read(16'h008, status);
    if (cycle - start > 10_000) begin
      tb_fail("commit still pending after memory released the held read");
      break;
    end
  end while (status[1]);
  hly_model_commit_done();
  dt_wait_done(held, 10_000, "held read");
  void'(dt_check_read(held, held_expected, 2'b00, "read in flight across the commit"));
  dt_mem_ready(100, 0);
endtask

initial begin
  if (test_selected("unc_dma_copy")) begin
    wait_ready();
    test_unc_dma_copy();
    finish_test();
  end
end
