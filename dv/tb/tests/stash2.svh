// ============================================================================
// stash2.svh : ring hand-over, recommit and decision rate of two stash ports
// ============================================================================

localparam logic [31:0] TP_INFLIGHT = 32'h0001_0000;

logic [31:0] tp_seq[STASH_PORTS] = '{default: 32'h0};

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------

// A register write whose PSLVERR the caller checks. The model is told the
// outcome of a write it cannot predict, as reg_write does.
task automatic tp_write(input logic [15:0] addr, input logic [31:0] data, output logic err);
  int predicted;
  u_apb.write(addr, data, err);
  predicted = hly_model_apb_write(int'(addr), int'(data), 'hF, apb_access_cycle());
  if (predicted == -2) hly_model_apb_result(int'(addr), int'(data), 'hF, int'(err));
  if (predicted >= 0 && err !== 1'(predicted)) begin
    tb_fail($sformatf(
            "APB write 0x%04h = 0x%08h: PSLVERR %b, model %0d", addr, data, err, predicted));
  end
endtask

// RING_CTRL without the model's compare, which it skips while bursts may be open
task automatic tp_ring_ctrl(int ring, output logic [31:0] value);
  logic err;
  u_apb.read(16'h400 + 16'(32 * ring), value, err);
  if (err !== 1'b0) tb_fail($sformatf("RING_CTRL of ring %0d answered PSLVERR", ring));
endtask

function automatic void tp_pace(int port, int unsigned beats_per_1000);
  if (port == 0) u_stash.set_pace(beats_per_1000);
  else u_stash1.set_pace(beats_per_1000);
endfunction

function automatic void tp_count_stalls(int port, bit on);
  if (port == 0) u_stash.count_stalls(on);
  else u_stash1.count_stalls(on);
endfunction

function automatic longint tp_stalls(int port);
  return (port == 0) ? u_stash.stall_cycles : u_stash1.stall_cycles;
endfunction

// Wait until the port's REC_PROD stops moving with bursts still to send
task automatic tp_wait_stuck(int port, longint limit, string what);
  logic [31:0] prod;
  logic [31:0] previous;
  logic err;
  longint start;
  start    = cycle;
  previous = 32'hFFFF_FFFF;
  forever begin
    wait_cycles(1000);
    u_apb.read(st_rec_regs(port) + 16'h0C, prod, err);
    if (prod == previous && st_port_pending(port) != 0) break;
    previous = prod;
    if (cycle - start > limit) begin
      tb_fail($sformatf("%s: port %0d never stalled (REC_PROD 0x%08h, %0d bursts to send)", what,
                        port, prod, st_port_pending(port)));
      break;
    end
  end
  $display("%s: port %0d stalled with REC_PROD 0x%08h and %0d bursts to send at cycle %0d", what,
           port, prod, st_port_pending(port), cycle);
endtask

// Cycles in which a stash port's line request waits at the crossbar
longint tp_xbar_wait[STASH_PORTS] = '{default: 0};

`ifndef HLY_TB_NETLIST
for (genvar p = 0; p < STASH_PORTS; p++) begin : g_tp_xbar
  always @(posedge clk) begin
    if (u_dut.src_req_valid[SRC_STASH+p] && !u_dut.src_req_ready[SRC_STASH+p]) begin
      tp_xbar_wait[p]++;
    end
  end
end
`endif

// ----------------------------------------------------------------------------
// A ring handed from port 0 to port 1
// ----------------------------------------------------------------------------

task automatic test_stash2_sp1();
  string what = "port change";
  logic [31:0] value;
  logic err;
  int first[STASH_PORTS];
  int count;
  longint prod;
  st_setup_both(1'b0);
  st_port_ring(0, 0, ST_RING0_MB, 1, 0, 8'b0000_0001);
  st_channel(st_port_channel(0, 0), 0, 1'b1);
  st_channel(st_port_channel(1, 0), 0, 1'b1);

  // Port 0's ring lines hold one way of their partition and evict each
  // other, and memory takes no write, so its bursts stop in flight once the
  // write-back buffers are full
  reg_write(16'h040 + 16'(4 * ST_RING_PART), 32'h0000_0001);
  g_mem[0].u_mem.set_wr_hold(1'b1);
  g_mem[1].u_mem.set_wr_hold(1'b1);
  for (int i = 0; i < 40; i++) begin
    st_port_send(0, st_burst(0, tp_seq[0], 4096));
    tp_seq[0]++;
  end
  tp_wait_stuck(0, 200_000, what);

  // Enabled: a port change is refused whatever INFLIGHT says
  tp_ring_ctrl(0, value);
  $display("%s: RING_CTRL 0x%08h with port 0 stalled", what, value);
  if ((value & TP_INFLIGHT) == 0) tb_fail({what, ": INFLIGHT clear with bursts in flight"});
  tp_write(16'h400, 32'h0000_0109, err);
  if (err !== 1'b1) tb_fail({what, ": port change of an enabled ring taken"});

  // Disabled with bursts in flight: the change is still refused
  tp_write(16'h400, 32'h0000_0100, err);
  if (err !== 1'b0) tb_fail({what, ": clearing EN refused"});
  tp_ring_ctrl(0, value);
  if (value != (32'h0000_0100 | TP_INFLIGHT)) begin
    tb_fail($sformatf("%s: RING_CTRL 0x%08h after the disable, bursts in flight", what, value));
  end
  tp_write(16'h400, 32'h0000_0108, err);
  if (err !== 1'b1) tb_fail({what, ": port change taken with bursts in flight"});
  tp_ring_ctrl(0, value);
  if (value[3] !== 1'b0) tb_fail($sformatf("%s: PORT moved by a refused write (0x%08h)", what, value));

  // Memory takes writes again, every burst of port 0 retires, and the change is taken
  g_mem[0].u_mem.set_wr_hold(1'b0);
  g_mem[1].u_mem.set_wr_hold(1'b0);
  st_port_wait_quiet(0, 200_000, what);
  reg_write(16'h040 + 16'(4 * ST_RING_PART), 32'h0000_FFFF);
  tp_ring_ctrl(0, value);
  if (value != 32'h0000_0100) tb_fail($sformatf("%s: RING_CTRL 0x%08h once drained", what, value));
  tp_write(16'h400, 32'h0000_0108, err);
  if (err !== 1'b0) tb_fail({what, ": port change refused once every burst retired"});
  tp_write(16'h400, 32'h0000_0109, err);
  if (err !== 1'b0) tb_fail({what, ": enable on port 1 refused"});
  reg_read(16'h400, value);

  // Both ports send on their channel 0, and only port 1's bursts reach ring 0
  first[0] = hly_model_stash_port_count(0);
  first[1] = hly_model_stash_port_count(1);
  for (int i = 0; i < 24; i++) begin
    st_port_send(0, st_burst(0, tp_seq[0], 4096));
    tp_seq[0]++;
    st_port_send(1, st_burst(0, tp_seq[1], 4096));
    tp_seq[1]++;
  end
  st_port_wait_quiet(0, 100_000, what);
  st_port_wait_quiet(1, 100_000, what);
  u_apb.read(16'h40C, value, err);
  prod = longint'(value[23:0]);
  $display("%s: ring 0 producer %0d lines after 24 bursts of port 1", what, prod);
  if (prod != 24 * 64 || value[31]) begin
    tb_fail($sformatf("%s: RING_PROD 0x%08h, 24 bursts of 64 lines expected", what, value));
  end
  count = hly_model_stash_port_count(0);
  for (int index = first[0]; index < count; index++) begin
    if (hly_model_stash_port_field(0, index, FIELD_REASON) != 8) begin
      tb_fail($sformatf("%s: port 0 burst %0d not dropped for no ring", what, index));
    end
  end
  st_check_regs(what);
  st_port_check_records(0, first[0], count - 1, what);
  st_port_check_records(1, first[1], hly_model_stash_port_count(1) - 1, what);
  st_check_ring(0, 0, 24 * 64, what);
  st_check_errlog(what);
endtask

// ----------------------------------------------------------------------------
// Port 1's ring window recommitted with its line writes in flight
// ----------------------------------------------------------------------------

// The window keeps its translation and moves to another partition with ISO
// set, so every line is read back through the same addresses
task automatic test_stash2_recommit();
  string what = "recommit, port 1";
  logic [31:0] status;
  longint start;
  int count;
  st_setup_both(1'b0);
  st_port_ring(1, 1, ST_RING1_MB, 2, 1, 8'b0000_0001);
  st_channel(st_port_channel(1, 0), 0, 1'b1);

  // Port 1's lines evict each other in one way and memory takes no write
  reg_write(16'h040 + 16'(4 * ST_RING_PART), 32'h0000_0001);
  g_mem[0].u_mem.set_wr_hold(1'b1);
  g_mem[1].u_mem.set_wr_hold(1'b1);
  for (int i = 0; i < 40; i++) begin
    st_port_send(1, st_burst(0, tp_seq[1], 4096));
    tp_seq[1]++;
  end
  tp_wait_stuck(1, 200_000, what);

  // The commit waits for the bursts in flight to the changed window
  dt_set_window(ST_WIN_RING1, st_ring_win_ctrl(1, 1'b0, 3) | 32'h10, ST_RING1_MB, ST_RING1_MB + 1,
                ST_RING1_MB + ST_REMAP_OFFSET);
  reg_write(16'h00C, 32'h1);
  wait_cycles(3000);
  reg_read(16'h008, status);
  if (!status[1]) tb_fail({what, ": commit done with the window's bursts held in flight"});
  g_mem[0].u_mem.set_wr_hold(1'b0);
  g_mem[1].u_mem.set_wr_hold(1'b0);
  start = cycle;
  do begin
    reg_read(16'h008, status);
    if (cycle - start > 100_000) begin
      tb_fail({what, ": commit still pending after memory took writes again"});
      break;
    end
  end while (status[1]);
  hly_model_commit_done();
  $display("%s: swap seen %0d cycles after memory took writes again", what, cycle - start);

  // Bursts decided after the swap, then everything read back
  reg_write(16'h040 + 16'(4 * ST_RING_PART), 32'h0000_FFFF);
  for (int i = 0; i < 8; i++) begin
    st_port_send(1, st_burst(0, tp_seq[1], 4096));
    tp_seq[1]++;
  end
  st_port_wait_quiet(1, 200_000, what);
  count = hly_model_stash_port_count(1);
  st_check_regs(what);
  st_port_check_records(1, 0, count - 1, what);
  st_check_ring(1, 0, int'(hly_model_stash_ring(1, RING_FILL)), what);
  st_check_errlog(what);
endtask

// ----------------------------------------------------------------------------
// 64-byte bursts every second cycle on one port and on both
// ----------------------------------------------------------------------------

// Bursts sent on the given ports at once, paced at one beat every two
// cycles. Returns each port's TREADY-low cycles and ring decisions.
task automatic tp_stream(bit [1:0] ports, int bursts, string what, output longint stalls[2],
                         output longint grants[2], output longint span[2]);
  longint xbar_start[STASH_PORTS];
  for (int p = 0; p < STASH_PORTS; p++) begin
    xbar_start[p] = tp_xbar_wait[p];
    if (!ports[p]) continue;
    tp_pace(p, 500);
    tp_count_stalls(p, 1'b1);
  end
`ifndef HLY_TB_NETLIST
  hly_tb_grants_pkg::start();
`endif
  for (int i = 0; i < bursts; i++) begin
    for (int p = 0; p < STASH_PORTS; p++) begin
      if (!ports[p]) continue;
      st_port_send(p, st_burst(0, tp_seq[p], 64));
      tp_seq[p]++;
    end
  end
  for (int p = 0; p < STASH_PORTS; p++) begin
    if (ports[p]) st_port_wait_sent(p, 100_000, what);
  end
  wait_cycles(20);
`ifndef HLY_TB_NETLIST
  hly_tb_grants_pkg::counting = 1'b0;
`endif
  for (int p = 0; p < STASH_PORTS; p++) begin
    stalls[p] = 0;
    grants[p] = 0;
    span[p]   = 0;
    if (!ports[p]) continue;
    stalls[p] = tp_stalls(p);
    tp_count_stalls(p, 1'b0);
    tp_pace(p, 0);
`ifndef HLY_TB_NETLIST
    grants[p] = hly_tb_grants_pkg::grants[p];
    span[p]   = hly_tb_grants_pkg::last[p] - hly_tb_grants_pkg::first[p];
    $display(
        "%s: port %0d, %0d decisions over %0d cycles, %0d later than two cycles (widest %0d), %0d granted after their third cycle (longest %0d)",
        what, p, grants[p], span[p], hly_tb_grants_pkg::late[p], hly_tb_grants_pkg::widest[p],
        hly_tb_grants_pkg::slow[p], hly_tb_grants_pkg::oldest[p]);
    if (hly_tb_grants_pkg::slow[p] != 0) begin
      tb_fail($sformatf("%s: %0d decisions of port %0d granted after the third cycle of their request",
                        what, hly_tb_grants_pkg::slow[p], p));
    end
    $display("%s: port %0d, TREADY low %0d cycles, line requests waiting at the crossbar %0d cycles",
             what, p, stalls[p], tp_xbar_wait[p] - xbar_start[p]);
`endif
  end
  for (int p = 0; p < STASH_PORTS; p++) begin
    if (ports[p]) st_port_wait_quiet(p, 100_000, what);
  end
endtask

task automatic test_stash2_sp2();
  string what = "decision rate";
  int bursts = 800;
  longint alone[2];
  longint both[2];
  longint grants[2];
  longint span[2];
  longint unused[2];
  int first[STASH_PORTS];
  void'($value$plusargs("BURSTS=%d", bursts));
  st_setup_both(1'b0);
  st_port_ring(0, 0, ST_RING0_MB, 1, 1, 8'b0000_0001);
  st_port_ring(1, 1, ST_RING1_MB, 2, 1, 8'b0000_0001);
  st_channel(st_port_channel(0, 0), 0, 1'b1);
  st_channel(st_port_channel(1, 0), 0, 1'b1);

  // Each port alone, then both at once
  tp_stream(2'b01, bursts, {what, ", port 0 alone"}, alone, grants, span);
  tp_stream(2'b10, bursts, {what, ", port 1 alone"}, unused, grants, span);
  alone[1] = unused[1];
  first[0] = hly_model_stash_port_count(0);
  first[1] = hly_model_stash_port_count(1);
  tp_stream(2'b11, bursts, {what, ", both ports"}, both, grants, span);

  // One decision every two cycles on each port, and no more backpressure
  // than the port shows alone
  for (int p = 0; p < STASH_PORTS; p++) begin
    if (both[p] > alone[p]) begin
      tb_fail($sformatf("%s: port %0d had TREADY low %0d cycles beside the other port, %0d alone",
                        what, p, both[p], alone[p]));
    end
`ifndef HLY_TB_NETLIST
    if (grants[p] != longint'(bursts)) begin
      tb_fail($sformatf("%s: port %0d made %0d decisions for %0d bursts", what, p, grants[p],
                        bursts));
    end
    if (span[p] > 2 * longint'(bursts - 1) + 8) begin
      tb_fail($sformatf("%s: port %0d took %0d cycles for %0d decisions, %0d at one every two",
                        what, p, span[p], bursts, 2 * (bursts - 1)));
    end
`endif
  end
  st_check_regs(what);
  st_port_check_records(0, first[0], first[0] + 63, what);
  st_port_check_records(1, first[1], first[1] + 63, what);
  st_port_check_records(0, hly_model_stash_port_count(0) - 64, hly_model_stash_port_count(0) - 1,
                        what);
  st_port_check_records(1, hly_model_stash_port_count(1) - 64, hly_model_stash_port_count(1) - 1,
                        what);
  st_check_errlog(what);
endtask

initial begin
  string name;
  if (test_selected("stash2_sp1")) name = "sp1";
  else if (test_selected("stash2_sp2")) name = "sp2";
  else if (test_selected("stash2_recommit")) name = "recommit";
  if (name != "") begin
    wait_ready();
    case (name)
      "sp1": test_stash2_sp1();
      "sp2": test_stash2_sp2();
      default: test_stash2_recommit();
    endcase
    st_finish_report();
    finish_test();
  end
end
