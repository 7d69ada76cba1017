// ============================================================================
// commit_wait.svh : window commit waiting for a read in flight
// ============================================================================

task automatic cw_write(logic [15:0] addr, logic [31:0] data, logic expect_err, string what);
  logic err;
  u_apb.write(addr, data, err);
  if (err !== expect_err) begin
    tb_fail($sformatf(
            "%s: write 0x%08h to 0x%04h answered PSLVERR=%b, expected %b",
            what,
            data,
            addr,
            err,
            expect_err
            ));
  end
endtask

task automatic cw_read(logic [15:0] addr, output logic [31:0] data);
  logic err;
  u_apb.read(addr, data, err);
  if (err !== 1'b0) tb_fail($sformatf("read 0x%04h answered PSLVERR", addr));
endtask

task automatic cw_expect(logic [15:0] addr, logic [31:0] mask, logic [31:0] expected, string what);
  logic [31:0] data;
  cw_read(addr, data);
  if ((data & mask) !== (expected & mask)) begin
    tb_fail($sformatf(
            "%s: 0x%04h reads 0x%08h, expected 0x%08h", what, addr, data & mask, expected & mask));
  end
endtask

// Commit and poll STATUS until the pending bit clears; returns the cycle seen clear
task automatic cw_commit(longint limit, output longint done_cycle);
  logic [31:0] status;
  longint start;
  cw_write(16'h00C, 32'h1, 1'b0, "COMMIT");
  start = cycle;
  do begin
    cw_read(16'h008, status);
    if (cycle - start > limit) begin
      tb_fail($sformatf("commit still pending after %0d cycles", limit));
      break;
    end
  end while (status[1]);
  done_cycle = cycle;
endtask

function automatic int unsigned cw_mem_reads_open();
  return g_mem[0].u_mem.get_rd_outstanding() + g_mem[1].u_mem.get_rd_outstanding();
endfunction

// A 64-byte read of one line, checked byte by byte against memory at the translated address
function automatic void cw_check_line(hly_axi_txn txn, addr_t translated, string what);
  logic [7:0] expected;
  if (!txn.done) begin
    tb_fail($sformatf("%s: read not complete", what));
    return;
  end
  foreach (txn.resp[beat]) begin
    if (txn.resp[beat] != 2'b00)
      tb_fail($sformatf("%s: beat %0d answered %0d", what, beat, txn.resp[beat]));
  end
  if (txn.rdata.size() != 2) begin
    tb_fail($sformatf("%s: %0d beats, expected 2", what, txn.rdata.size()));
    return;
  end
  for (int index = 0; index < 64; index++) begin
    expected = hly_mem_img_pkg::mem_read_byte(translated + addr_t'(index));
    if (txn.rdata[index/32][8*(index%32)+:8] !== expected) begin
      tb_fail($sformatf(
              "%s: byte %0d is 0x%02h, expected 0x%02h from translated 0x%010h",
              what,
              index,
              txn.rdata[index/32][8*(index%32)+:8],
              expected,
              translated
              ));
      return;
    end
  end
endfunction

task automatic test_commit_wait();
  localparam addr_t PA_HELD = 40'h00_0010_0000;
  localparam addr_t PA_WAITS = 40'h00_0010_0040;
  localparam addr_t PA_OTHER = 40'h00_0020_0000;
  localparam addr_t OLD_HELD = 40'h00_1010_0000;
  localparam addr_t NEW_WAITS = 40'h00_2010_0040;
  localparam addr_t OTHER_XLATED = 40'h00_1020_0000;
  hly_axi_txn held;
  hly_axi_txn waits;
  hly_axi_txn other;
  logic [31:0] status;
  longint start;
  longint swap_seen;
  int polls;

  // Window 0 at MiB 0x001 to 0x101, window 1 at MiB 0x002 to 0x102
  cw_write(16'h104, 32'h001, 1'b0, "WIN_BASE[0]");
  cw_write(16'h108, 32'h001, 1'b0, "WIN_LIMIT[0]");
  cw_write(16'h10C, 32'h101, 1'b0, "WIN_REMAP[0]");
  cw_write(16'h100, 32'h3, 1'b0, "WIN_CTRL[0]");
  cw_write(16'h114, 32'h002, 1'b0, "WIN_BASE[1]");
  cw_write(16'h118, 32'h002, 1'b0, "WIN_LIMIT[1]");
  cw_write(16'h11C, 32'h102, 1'b0, "WIN_REMAP[1]");
  cw_write(16'h110, 32'h3, 1'b0, "WIN_CTRL[1]");
  cw_commit(2000, swap_seen);
  cw_write(16'h020, 32'hFFFF_FFFF, 1'b0, "INT_CAUSE clear");
  cw_expect(16'h020, 32'h0003_0FFF, 32'h0, "INT_CAUSE clear");

  // A read of window 0 whose fill memory holds
  g_mem[0].u_mem.set_rd_hold_range(OLD_HELD, OLD_HELD + 63);
  g_mem[1].u_mem.set_rd_hold_range(OLD_HELD, OLD_HELD + 63);
  held = make_burst(1'b0, PA_HELD, 8'd1, 3'd5, BURST_INCR, 6'd1);
  held.model_on = 1'b0;
  host_push(0, held);
  start = cycle;
  while (cw_mem_reads_open() == 0) begin
    if (cycle - start > 5000) begin
      tb_fail("the held read never reached memory");
      break;
    end
    @(posedge clk);
  end

  // Window 0 remapped to 0x201 and committed while the read is in flight
  cw_write(16'h10C, 32'h201, 1'b0, "shadow WIN_REMAP[0]");
  cw_write(16'h00C, 32'h1, 1'b0, "COMMIT with a read in flight");
  cw_expect(16'h008, 32'h2, 32'h2, "STATUS.COMMIT_PENDING after COMMIT");

  // Shadow and COMMIT writes are refused while pending
  cw_write(16'h10C, 32'h301, 1'b1, "shadow WIN_REMAP[0] while pending");
  cw_write(16'h150, 32'h3, 1'b1, "shadow WIN_CTRL[5] while pending");
  cw_write(16'h00C, 32'h1, 1'b1, "COMMIT while pending");
  cw_expect(16'h10C, 32'hF_FFFF, 32'h201, "shadow WIN_REMAP[0] kept");
  cw_expect(16'h150, 32'h1FFF, 32'h0, "shadow WIN_CTRL[5] kept");
  cw_expect(16'h20C, 32'hF_FFFF, 32'h101, "active WIN_REMAP[0] before the swap");

  // A new read of the changed window waits at its port; the unchanged window serves
  waits = make_burst(1'b0, PA_WAITS, 8'd1, 3'd5, BURST_INCR, 6'd2);
  waits.model_on = 1'b0;
  host_push(1, waits);
  other = make_burst(1'b0, PA_OTHER, 8'd1, 3'd5, BURST_INCR, 6'd3);
  other.model_on = 1'b0;
  host_push(2, other);

  polls = 0;
  start = cycle;
  while (cycle - start < 1500) begin
    cw_read(16'h008, status);
    polls++;
    if (!status[1]) begin
      tb_fail($sformatf("COMMIT_PENDING cleared at cycle %0d with the read still held", cycle));
      break;
    end
  end
  if (waits.t_addr != 0) begin
    tb_fail($sformatf("read of the changed window accepted at cycle %0d while pending", waits.t_addr
            ));
  end
  if (held.done) tb_fail("held read completed while memory held its data");
  if (!other.done) tb_fail("read of the unchanged window did not complete while pending");
  else cw_check_line(other, OTHER_XLATED, "unchanged window read");
  cw_expect(16'h020, 32'h0001_0000, 32'h0, "COMMIT_DONE before the swap");

  // Release memory; the held read completes with the old translation, then the swap
  g_mem[0].u_mem.clear_holds();
  g_mem[1].u_mem.clear_holds();
  start = cycle;
  do begin
    cw_read(16'h008, status);
    if (cycle - start > 5000) begin
      tb_fail("commit still pending 5000 cycles after memory released the read");
      break;
    end
  end while (status[1]);
  swap_seen = cycle;
  while (!held.done && cycle - start < 5000) @(posedge clk);
  cw_check_line(held, OLD_HELD, "read in flight across the commit");
  if (held.done && held.t_done > swap_seen) begin
    tb_fail(
        $sformatf(
        "swap seen at cycle %0d before the in-flight read completed at %0d", swap_seen, held.t_done
        ));
  end
  cw_expect(16'h020, 32'h0001_0000, 32'h0001_0000, "COMMIT_DONE after the swap");
  cw_expect(16'h20C, 32'hF_FFFF, 32'h201, "active WIN_REMAP[0] after the swap");

  // The waiting read is taken after the swap and uses the new translation
  while (!waits.done && cycle - start < 10000) @(posedge clk);
  if (waits.done && waits.t_addr < held.t_done) begin
    tb_fail($sformatf(
            "waiting read accepted at %0d, before the in-flight read completed at %0d",
            waits.t_addr,
            held.t_done
            ));
  end
  cw_check_line(waits, NEW_WAITS, "read that waited for the swap");
  $display("commit_wait: held read done at %0d, swap seen at %0d, waiting read taken at %0d",
           held.t_done, swap_seen, waits.t_addr);
  cw_write(16'h020, 32'hFFFF_FFFF, 1'b0, "INT_CAUSE clear");
endtask

initial begin
  if (test_selected("commit_wait")) begin
    wait_ready();
    test_commit_wait();
    finish_test();
  end
end
