// ============================================================================
// reset_sweep.svh : resets of one to eight edges in mixed traffic
// ============================================================================

// Port 0 stores into ring 0 with overwrite, port 1 captures into ring 1, and
// ring 5 stays disabled, so that its triggers are refused
localparam int RS_RING = 0;
localparam int RS_CAP_PORT = 1;
localparam int RS_OFF_RING = 5;
localparam int RS_SPARE_RING = 6;
localparam int RS_LOG2_SEGS = 2;
localparam int RS_MAX_EDGES = 8;

// Host address in no window, and the host that holds the commit open
localparam addr_t RS_NOWHERE = 40'h00_0300_0000;
localparam int RS_HELD_HOST = 3;

// Field masks
localparam logic [31:0] RS_INT_MASK = 32'h007F_0FFF;
localparam logic [31:0] RS_PTR_MASK = 32'h80FF_FFFF;
localparam logic [31:0] RS_MB_MASK = 32'h000F_FFFF;

// ----------------------------------------------------------------------------
// Registers that reset
// ----------------------------------------------------------------------------

typedef struct {
  logic [15:0] addr;
  string       name;
  logic [31:0] mask;
  logic [31:0] value;
  bit          counter;
} rs_reg_t;

rs_reg_t rs_regs[$];

function automatic void rs_add(logic [15:0] addr, string name, logic [31:0] mask,
                               logic [31:0] value, bit counter = 1'b0);
  rs_regs.push_back('{addr, name, mask, value, counter});
endfunction

// Reset values and fields of every readable register. Write-only registers
// read 0 in any state, so they are left out.
function automatic void rs_build_table();
  logic [15:0] base;
  rs_regs.delete();

  // Global
  rs_add(16'h000, "ID", 32'hFFFF_FFFF, 32'h484C_5901);
  rs_add(16'h004, "CONFIG", 32'h0000_FFFF, {16'd0, 8'd16, 4'($clog2(SETS)), 4'($clog2(SLICES))});
  rs_add(16'h008, "STATUS", 32'h0000_0007, 32'h1);
  rs_add(16'h010, "AGE_LIMIT", 32'h0000_00FF, 32'd64);
  rs_add(16'h014, "COALESCE_WAIT", 32'h0000_00FF, 32'd8);
  rs_add(16'h018, "SCRUB_INTERVAL", 32'h00FF_FFFF, 32'd0);
  rs_add(16'h020, "INT_CAUSE", RS_INT_MASK, 32'd0);
  rs_add(16'h024, "INT_ENABLE", RS_INT_MASK, 32'd0);
  rs_add(16'h030, "ERRLOG_INFO", 32'h8000_0F1F, 32'd0);
  rs_add(16'h034, "ERRLOG_ADDR_LO", 32'hFFFF_FFFF, 32'd0);
  rs_add(16'h038, "ERRLOG_ADDR_HI", 32'h0000_00FF, 32'd0);
  rs_add(16'h03C, "ERRLOG_COUNT", 32'hFFFF_FFFF, 32'd0);
  for (int p = 0; p < PARTS; p++) begin
    rs_add(16'h040 + 16'(4 * p), $sformatf("PART_MASK[%0d]", p), 32'h0000_FFFF, 32'h0000_FFFF);
    rs_add(16'h0C0 + 16'(4 * p), $sformatf("BW_CTRL[%0d]", p), 32'h03FF_3FFF, 32'd0);
  end

  // Windows, shadow and active
  for (int w = 0; w < WINDOWS; w++) begin
    for (int copy = 0; copy < 2; copy++) begin
      string prefix;
      prefix = (copy == 0) ? "" : "active ";
      base   = 16'h100 + 16'(256 * copy + 16 * w);
      rs_add(base + 16'h0, $sformatf("%sWIN_CTRL[%0d]", prefix, w), 32'h0000_1FFF, 32'd0);
      rs_add(base + 16'h4, $sformatf("%sWIN_BASE[%0d]", prefix, w), RS_MB_MASK, 32'd0);
      rs_add(base + 16'h8, $sformatf("%sWIN_LIMIT[%0d]", prefix, w), RS_MB_MASK, 32'd0);
      rs_add(base + 16'hC, $sformatf("%sWIN_REMAP[%0d]", prefix, w), RS_MB_MASK, 32'd0);
    end
  end

  // Capture registers and rings
  for (int r = 0; r < RINGS; r++) begin
    base = 16'h300 + 16'(32 * r);
    rs_add(base + 16'h00, $sformatf("CAP_CTRL[%0d]", r), 32'h0000_0007, 32'd1);
    rs_add(base + 16'h04, $sformatf("CAP_POST[%0d]", r), 32'h00FF_FFFF, 32'd0);
    rs_add(base + 16'h10, $sformatf("CAP_STATUS[%0d]", r), 32'h3FFF_FFFF, 32'd0);
    rs_add(base + 16'h14, $sformatf("CAP_MISSED[%0d]", r), 32'hFFFF_FFFF, 32'd0);
    base = 16'h400 + 16'(32 * r);
    rs_add(base + 16'h00, $sformatf("RING_CTRL[%0d]", r), 32'h0001_FF0F, 32'd0);
    rs_add(base + 16'h04, $sformatf("RING_BASE[%0d]", r), RS_MB_MASK, 32'd0);
    rs_add(base + 16'h08, $sformatf("RING_SIZE[%0d]", r), 32'h0000_00FF, 32'd1);
    rs_add(base + 16'h0C, $sformatf("RING_PROD[%0d]", r), RS_PTR_MASK, 32'd0);
    rs_add(base + 16'h10, $sformatf("RING_CONS[%0d]", r), RS_PTR_MASK, 32'd0);
    rs_add(base + 16'h14, $sformatf("RING_WMARK[%0d]", r), 32'h00FF_FFFF, 32'd0);
    rs_add(base + 16'h18, $sformatf("RING_LOSS_LO[%0d]", r), 32'hFFFF_FFFF, 32'd0, 1'b1);
    rs_add(base + 16'h1C, $sformatf("RING_LOSS_HI[%0d]", r), 32'hFFFF_FFFF, 32'd0, 1'b1);
  end

  // Record rings
  for (int p = 0; p < STASH_PORTS; p++) begin
    base = st_rec_regs(p);
    rs_add(base + 16'h00, $sformatf("REC_CTRL[%0d]", p), 32'h0000_00E1, 32'd0);
    rs_add(base + 16'h04, $sformatf("REC_BASE[%0d]", p), RS_MB_MASK, 32'd0);
    rs_add(base + 16'h08, $sformatf("REC_SIZE[%0d]", p), 32'h0000_00FF, 32'd1);
    rs_add(base + 16'h0C, $sformatf("REC_PROD[%0d]", p), RS_PTR_MASK, 32'd0);
    rs_add(base + 16'h10, $sformatf("REC_CONS[%0d]", p), RS_PTR_MASK, 32'd0);
    rs_add(base + 16'h14, $sformatf("REC_WMARK[%0d]", p), 32'h00FF_FFFF, 32'd0);
  end

  // Channels
  for (int c = 0; c < CHANNELS; c++) begin
    base = 16'h600 + 16'(16 * c);
    rs_add(base + 16'h0, $sformatf("CH_CTRL[%0d]", c), 32'h0000_0003, 32'd0);
    rs_add(base + 16'h4, $sformatf("CH_START_SEQ[%0d]", c), 32'hFFFF_FFFF, 32'd0);
    rs_add(base + 16'h8, $sformatf("CH_EXPECT[%0d]", c), 32'hFFFF_FFFF, 32'd0);
  end

  // Maintenance
  rs_add(16'h700, "MAINT_CMD", 32'h8000_007F, 32'd0);
  rs_add(16'h704, "MAINT_START_LO", 32'hFFFF_FFC0, 32'd0);
  rs_add(16'h708, "MAINT_START_HI", 32'h0000_00FF, 32'd0);
  rs_add(16'h70C, "MAINT_END_LO", 32'hFFFF_FFC0, 32'd0);
  rs_add(16'h710, "MAINT_END_HI", 32'h0000_00FF, 32'd0);
  rs_add(16'h714, "MAINT_STATUS", 32'h0000_0001, 32'd0);
  rs_add(16'h718, "MAINT_KEPT", 32'hFFFF_FFFF, 32'd0);

  // Counters, read through a snapshot
  for (int p = 0; p < PARTS; p++) begin
    for (int word = 0; word < 6; word++) begin
      rs_add(16'h900 + 16'(32 * p + 4 * word), $sformatf("PART counter %0d word %0d", p, word),
             32'hFFFF_FFFF, 32'd0, 1'b1);
    end
  end
  for (int c = 0; c < CHANNELS; c++) begin
    for (int word = 0; word < 10; word++) begin
      rs_add(st_class_addr(c, word / 2) + 16'(4 * (word % 2)), $sformatf(
             "CH_CLASS %0d word %0d", c, word), 32'hFFFF_FFFF, 32'd0, 1'b1);
    end
  end
  for (int p = 0; p < PARTS; p++) begin
    for (int port = 0; port < MEM_PORTS; port++) begin
      for (int word = 0; word < 4; word++) begin
        rs_add(16'hC00 + 16'(64 * p + 32 * port + 4 * word), $sformatf(
               "MEM_%s_LINES[%0d][%0d] word %0d", word < 2 ? "RD" : "WR", p, port, word % 2),
               32'hFFFF_FFFF, 32'd0, 1'b1);
      end
    end
  end
endfunction

// Registers outside the window table away from their reset values, read
// without the model while traffic runs
task automatic rs_count_changed(output int changed);
  logic [31:0] value;
  changed = 0;
  foreach (rs_regs[i]) begin
    if (rs_regs[i].counter || (rs_regs[i].addr >= 16'h100 && rs_regs[i].addr < 16'h300)) continue;
    cr_read(rs_regs[i].addr, value);
    if ((value & rs_regs[i].mask) !== (rs_regs[i].value & rs_regs[i].mask)) changed++;
  end
endtask

// Every register of the table at its reset value, the counters after a
// snapshot
task automatic rs_check_reset_values(string what);
  logic [31:0] value;
  int wrong;
  wrong = 0;
  for (int pass = 0; pass < 2; pass++) begin
    if (pass == 1) reg_write(16'h800, 32'h1);
    foreach (rs_regs[i]) begin
      if (rs_regs[i].counter != pass) continue;
      reg_read(rs_regs[i].addr, value);
      if ((value & rs_regs[i].mask) !== (rs_regs[i].value & rs_regs[i].mask)) begin
        wrong++;
        tb_fail($sformatf(
                "%s: %s (0x%04h) reads 0x%08h, reset value 0x%08h under mask 0x%08h",
                what,
                rs_regs[i].name,
                rs_regs[i].addr,
                value,
                rs_regs[i].value,
                rs_regs[i].mask
                ));
      end
    end
  end
  $display("%s: %0d of %0d registers differ from their reset values", what, wrong, rs_regs.size());
endtask

// ----------------------------------------------------------------------------
// Interrupt output
// ----------------------------------------------------------------------------

// From the first reset edge until INT_ENABLE is written again, no cause is
// enabled and o_irq must stay low
bit rs_irq_quiet = 1'b0;

always @(posedge clk) begin
  if (rs_irq_quiet && irq !== 1'b0) begin
    tb_fail($sformatf("o_irq %b with INT_ENABLE at its reset value", irq));
    rs_irq_quiet = 1'b0;
  end
end

// ----------------------------------------------------------------------------
// Set-up and traffic
// ----------------------------------------------------------------------------

logic [31:0] rs_seq = 32'h0;
int rs_post = 64;

// Testbench state that follows the block's own reset
function automatic void rs_forget();
  dt_forget_windows();
  st_rec_on = 1'b0;
  rs_seq = 32'h0;
  cr_seq = 32'h0;
  cr_sent.delete();
  cr_records.delete();
  cr_events.delete();
  foreach (cr_missed[r]) cr_missed[r] = 0;
  cr_miss_owed = 1'b0;
  cr_lock_mark = 0;
  cr_exp_locks = 0;
  cr_lock_unknown = 1'b0;
  g_mem[0].u_mem.clear_holds();
  g_mem[1].u_mem.clear_holds();
endfunction

// Host windows 0, 4 and 5, the stash and record windows, both record rings,
// ring 0 of port 0 and capture ring 1 of port 1
task automatic rs_configure(string what);
  rs_post = 64 << pick(0, 3);
  rm_windows(1'(pick(0, 1)));
  cr_setup(RS_CAP_PORT, RS_LOG2_SEGS, rs_post);
  st_ring(RS_RING, ST_RING0_MB, 1, 1, 8'b0000_0001);
  st_resync(0, 0);
  cr_enable(what);
endtask

// A trigger of disabled ring 5 is refused and counted
task automatic rs_refuse_off_ring(string what);
  cr_write_expect(cr_cap(RS_OFF_RING, CR_TRIGGER), 32'h1, 1'b1, {what, ", trigger of ring 5"});
  cr_missed[RS_OFF_RING]++;
endtask

// Settings away from reset in unused partitions, rings and channels, and
// INT_ENABLE with every cause
task automatic rs_change_settings();
  int size;
  int log2;
  reg_write(16'h010, 32'(pick(1, 63)));
  reg_write(16'h014, 32'(pick(9, 40)));
  reg_write(16'h018, 32'(pick(500, 5000)));
  for (int p = 3; p < PARTS; p++) begin
    reg_write(16'h040 + 16'(4 * p), 32'(pick(1, 16'hFFFE)));
    reg_write(16'h0C0 + 16'(4 * p), 32'h1 | (32'(pick(1, 4095)) << 2) | (32'(pick(1, 1023)) << 16));
  end
  reg_write(16'h704, 32'h0123_4540);
  reg_write(16'h708, 32'h12);
  reg_write(16'h70C, 32'h0123_8FC0);
  reg_write(16'h710, 32'h12);

  size = pick(2, 255);
  log2 = pick(2, 4);
  reg_write(16'h404 + 16'(32 * RS_SPARE_RING), 32'h0AB);
  reg_write(16'h408 + 16'(32 * RS_SPARE_RING), 32'(size));
  reg_write(16'h414 + 16'(32 * RS_SPARE_RING), 32'(pick(1, 4000)));
  reg_write(cr_cap(RS_SPARE_RING, CR_CTRL), 32'(log2));
  reg_write(cr_cap(RS_SPARE_RING, CR_POST), 32'(pick(1, ((size * CR_LINES_PER_MB) >> log2) - 64)));
  reg_write(16'h400 + 16'(32 * RS_SPARE_RING), (32'd2 << 1) | (32'hA5 << 8));
  reg_write(16'h414 + 16'(32 * RS_RING), 32'(pick(1, 1000)));
  for (int p = 0; p < STASH_PORTS; p++) reg_write(st_rec_regs(p) + 16'h14, 32'(pick(1000, 5000)));
  for (int p = 0; p < STASH_PORTS; p++) st_channel(st_port_channel(p, 5), $urandom, 1'b1);

  rs_irq_quiet = 1'b0;
  reg_write(16'h024, RS_INT_MASK);
endtask

// A read in no window answers DECERR and is logged by its host
task automatic rs_decerr(int host, string what, output hly_axi_txn txn);
  txn = make_burst(1'b0, RS_NOWHERE + addr_t'(64 * host), 8'd1, 3'd5, BURST_INCR, 6'(host));
  txn.model_on = 1'b0;
  host_push(host, txn);
  dt_wait_done(txn, 20_000, {what, ", read in no window"});
  void'(dt_check_read(txn, null, 2'b11, {what, ", read in no window"}));
endtask

// The first error after a reset is logged with a count of exactly 1
task automatic rs_check_first_error(string what);
  hly_axi_txn txn;
  logic [31:0] info;
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] count;
  logic [31:0] causes;
  int host;
  host = pick(0, HOSTS - 1);
  rs_decerr(host, what, txn);
  wait_cycles(20);
  cr_read(16'h030, info);
  cr_read(16'h034, low);
  cr_read(16'h038, high);
  cr_read(16'h03C, count);
  cr_read(16'h020, causes);
  if (info[31] !== 1'b1 || info[4:0] !== 5'(ERR_DECERR) || info[11:8] !== 4'(host) ||
      low !== txn.addr[31:0] || high[7:0] !== txn.addr[39:32] || count !== 32'h1 ||
      causes[ERR_DECERR] !== 1'b1) begin
    tb_fail($sformatf(
            "%s: first error after reset logged as INFO 0x%08h ADDR 0x%02h_%08h COUNT 0x%08h INT_CAUSE 0x%08h, expected DECERR of host %0d at 0x%010h counted once",
            what,
            info,
            high[7:0],
            low,
            count,
            causes,
            host,
            txn.addr
            ));
  end
  dt_errlog_clear();
endtask

// Host and stash traffic checked against the model: records and ring data of
// port 0, and a capture of port 1 with a refused trigger while it is open
task automatic rs_checked_phase(string what);
  int count;
  hosts_backpressure(100, 100);
  hosts_gaps(0, 0);
  hosts_late_w(0, 0);
  dt_mem_ready(100, 0);
  sr_traffic(24, rs_seq, 0);
  rs_seq += 24;
  cr_send(3);
  fork
    rt_traffic(0, 25);
    rt_traffic(1, 25);
    rt_traffic(2, 25);
    rt_traffic(3, 25);
    begin
      wait_cycles(pick(50, 300));
      cr_trigger(1'b1, {what, ", capture"});
      cr_trigger(1'b0, {what, ", while open"});
      cr_send(rs_post / 64 + 2);
      rs_refuse_off_ring(what);
      cr_expect_missed(RS_OFF_RING, what);
    end
  join
  hosts_wait_idle(100_000);

  st_port_wait_quiet(0, 50_000, what);
  count = hly_model_stash_port_count(0);
  rc_port_check_records(0, 0, count - 1, what);
  st_check_ring(RS_RING, 0, int'(hly_model_stash_ring(RS_RING, RING_FILL)), what);
  cr_checkpoint(what);
  count = hly_model_stash_port_count(RS_CAP_PORT);
  rc_port_check_records(RS_CAP_PORT, 0, count - 1, what);
  st_check_regs(what);
endtask

// ----------------------------------------------------------------------------
// Load and reset
// ----------------------------------------------------------------------------

// Traffic on every port, then at drawn points the settings, a logged error,
// a commit held open by an uncached read that memory holds, an accepted
// trigger and refused ones, and a reset of `edges` edges
task automatic rs_load_and_reset(int unsigned edges, int kind, string what);
  hly_axi_txn held;
  hly_axi_txn logged;
  logic [31:0] status;
  logic [31:0] capture;
  logic err;
  int changed;
  longint start;
  bit nt;

  hosts_backpressure(70, 70);
  hosts_outstanding(16, 16);
  dt_mem_ready(60, 40);
  hosts_gaps(10, 10);
  hosts_late_w(20, 50);
  sr_traffic(300, rs_seq, 0);
  rs_seq += 300;
  cr_send(200);
  fork
    rt_traffic(0, 1000);
    rt_traffic(1, 1000);
    rt_traffic(2, 1000);
    rt_traffic(3, 1000);
  join_none

  wait_cycles(pick(50, 1000));
  rs_change_settings();
  rs_refuse_off_ring(what);
  rs_decerr(pick(0, HOSTS - 2), what, logged);
  rs_count_changed(changed);
  $display("%s: %0d registers away from their reset values", what, changed);
  if (changed < 40)
    tb_fail($sformatf("%s: only %0d registers changed before the reset", what, changed));

  // Commit of the uncached window behind a held read
  g_mem[0].u_mem.set_rd_hold_range(RM_HELD_XLATED, RM_HELD_XLATED + 63);
  g_mem[1].u_mem.set_rd_hold_range(RM_HELD_XLATED, RM_HELD_XLATED + 63);
  held = make_burst(1'b0, RM_HELD, 8'd1, 3'd5, BURST_INCR, 6'(RS_HELD_HOST));
  held.model_on = 1'b0;
  host_push(RS_HELD_HOST, held);
  dt_wait_accepted(held, 20_000, {what, ", held read"});
  cr_read(16'h100 + 16'(16 * RM_WIN_UNCACHED), status);
  nt = status[11];
  set_window(RM_WIN_UNCACHED, win_ctrl(1'b0, 0, 1'b0, 0, !nt, 1'b0), 20'h005, 20'h005, 20'h180);
  reg_write(16'h00C, 32'h1);
  wait_cycles(pick(0, 800));

  // A trigger accepted, then refused while it is open
  start = cycle;
  cr_write(cr_cap(cr_ring, CR_TRIGGER), 32'h1, err);
  if (err !== 1'b0) tb_fail($sformatf("%s: trigger of the capture ring refused", what));
  cr_write(cr_cap(cr_ring, CR_TRIGGER), 32'h1, err);
  if (err !== 1'b1) tb_fail($sformatf("%s: second trigger accepted while open", what));

  // Reset shortly after the trigger, in its post phase, or after its lock
  case (kind)
    0: wait_cycles(pick(0, 3));
    1: wait_cycles(pick(30, 400));
    default: begin
      cr_wait_state(CR_CLOSING, 50_000, what, capture);
      cr_wait_state(CR_IDLE, 50_000, what, capture);
      wait_cycles(pick(0, 300));
    end
  endcase
  cr_read(cr_cap(cr_ring, CR_STATUS), capture);
  cr_read(16'h008, status);
  disable fork;

  $display(
      "%s: reset of %0d edges at cycle %0d, %0d cycles after the trigger, CAP_STATUS %s, STATUS 0x%08h, %0d host transactions open, %0d and %0d bursts waiting",
      what, edges, cycle, cycle - start, cr_status_text(capture), status, hosts_pending(),
      st_port_pending(0), st_port_pending(1));
  if (hosts_pending() == 0) tb_fail({what, ": no host transaction open at the reset"});
  for (int p = 0; p < STASH_PORTS; p++) begin
    if (st_port_pending(p) == 0) tb_fail($sformatf("%s: no burst of port %0d waiting", what, p));
  end
  if (!status[1]) tb_fail({what, ": no commit pending at the reset"});
  if (capture == 32'h0) tb_fail({what, ": capture ring idle with nothing locked at the reset"});
  if (irq !== 1'b1) tb_fail($sformatf("%s: o_irq %b before the reset", what, irq));

  fork
    begin
      @(posedge clk);
      rs_irq_quiet <= 1'b1;
    end
  join_none
  reset_block(edges);
  rs_forget();
endtask

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------

// Every length from 1 to 8 edges once per eight rounds, in a drawn order,
// and the three trigger leads in turn
task automatic test_reset_sweep();
  int unsigned lengths[RS_MAX_EDGES];
  int rounds = RS_MAX_EDGES;
  int first_kind;
  void'($value$plusargs("RESET_ROUNDS=%d", rounds));
  for (int i = 0; i < RS_MAX_EDGES; i++) lengths[i] = i + 1;
  for (int i = RS_MAX_EDGES - 1; i > 0; i--) begin
    int j;
    int unsigned swap;
    j = pick(0, i);
    swap = lengths[i];
    lengths[i] = lengths[j];
    lengths[j] = swap;
  end
  first_kind = pick(0, 2);
  rs_build_table();

  rs_configure("power-up");
  rs_checked_phase("power-up");
  for (int round = 0; round < rounds; round++) begin
    string what;
    what = $sformatf("reset %0d", round);
    rs_load_and_reset(lengths[round%RS_MAX_EDGES], (first_kind + round) % 3, what);
    rs_check_reset_values(what);
    rs_check_first_error(what);
    rs_configure(what);
    rs_checked_phase(what);
  end
  dt_mem_ready(100, 0);
endtask

initial begin
  if (test_selected("reset_sweep")) begin
    wait_ready();
    test_reset_sweep();
    st_finish_report();
    finish_test();
  end
end
