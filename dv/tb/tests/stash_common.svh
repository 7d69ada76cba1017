// ============================================================================
// stash_common.svh : shared helpers of the stash top-level tests
// ============================================================================

// ----------------------------------------------------------------------------
// Address plan
// ----------------------------------------------------------------------------

// Host data window, ring windows and the window that reads the record ring
localparam int ST_WIN_HOST = 0;
localparam int ST_WIN_RING0 = 1;
localparam int ST_WIN_RING1 = 2;
localparam int ST_WIN_REC = 3;

localparam logic [19:0] ST_HOST_MB = 20'h001;
localparam logic [19:0] ST_RING0_MB = 20'h010;
localparam logic [19:0] ST_RING1_MB = 20'h012;
localparam logic [19:0] ST_REC_WIN_MB = 20'h020;
localparam logic [19:0] ST_REC_MB = 20'h120;
localparam logic [19:0] ST_REMAP_OFFSET = 20'h100;

localparam int ST_RING_PART = 1;
localparam int ST_REC_PART = 2;

// Record ring of stash port 1 and the window that reads it
localparam int ST_WIN_REC1 = 7;
localparam logic [19:0] ST_REC1_WIN_MB = 20'h021;
localparam logic [19:0] ST_REC1_MB = 20'h121;

// Ring bases as programmed, for the ring data reads
logic [19:0] st_ring_base[RINGS];
bit st_rec_on = 1'b0;

// Host that reads rings and records back
int st_reader = 0;

// Host transactions whose latency is measured
hly_axi_txn st_host_txns[$];

// ----------------------------------------------------------------------------
// Ports
// ----------------------------------------------------------------------------

function automatic void st_port_send(int port, hly_stash_burst burst);
  if (port == 0) u_stash.push(burst);
  else u_stash1.push(burst);
endfunction

function automatic int unsigned st_port_pending(int port);
  return (port == 0) ? u_stash.pending() : u_stash1.pending();
endfunction

function automatic logic [15:0] st_rec_regs(int port);
  return 16'h500 + 16'(32 * port);
endfunction

function automatic logic [19:0] st_rec_mb(int port);
  return (port == 0) ? ST_REC_MB : ST_REC1_MB;
endfunction

function automatic logic [19:0] st_rec_win_mb(int port);
  return (port == 0) ? ST_REC_WIN_MB : ST_REC1_WIN_MB;
endfunction

// CH_CLASS word of channel 8p + c, the channels of port 1 in their own block
function automatic logic [15:0] st_class_addr(int channel, int cls);
  if (channel < PORT_CHANNELS) return 16'hA00 + 16'(64 * channel + 8 * cls);
  return 16'hE00 + 16'(64 * (channel - PORT_CHANNELS) + 8 * cls);
endfunction

// ----------------------------------------------------------------------------
// Set-up
// ----------------------------------------------------------------------------

function automatic logic [31:0] st_ring_win_ctrl(int ring, bit discard, int part);
  return win_ctrl(1'b1, 1, 1'b0, part, 1'b0, discard) | (32'(ring) << 8);
endfunction

// A ring owned by a port, with CHANNEL_MAP over that port's channels
task automatic st_port_ring(int port, int ring, logic [19:0] base, int size, int policy,
                            logic [7:0] channels);
  logic [15:0] regs;
  regs = 16'h400 + 16'(32 * ring);
  reg_write(regs + 16'h04, 32'(base));
  reg_write(regs + 16'h08, 32'(size));
  reg_write(regs + 16'h00, 32'h1 | (32'(policy) << 1) | (32'(port) << 3) | (32'(channels) << 8));
  st_ring_base[ring] = base;
endtask

task automatic st_ring(int ring, logic [19:0] base, int size, int policy, logic [7:0] channels);
  st_port_ring(0, ring, base, size, policy, channels);
endtask

task automatic st_ring_off(int ring);
  logic [31:0] value;
  logic [15:0] regs;
  regs = 16'h400 + 16'(32 * ring);
  reg_read(regs, value);
  reg_write(regs, value & ~32'h1);
endtask

task automatic st_channel(int channel, logic [31:0] start, bit enable);
  reg_write(16'h604 + 16'(16 * channel), start);
  reg_write(16'h600 + 16'(16 * channel), 32'(enable));
endtask

task automatic st_resync(int channel, logic [31:0] start);
  reg_write(16'h604 + 16'(16 * channel), start);
  reg_write(16'h600 + 16'(16 * channel), 32'h3);
endtask

// Windows of rings 0 and 1, the host data window and the record ring, then
// the record ring enabled. Ring 0 is 1 MiB and ring 1 is 2 MiB.
task automatic st_setup_windows(bit discard);
  dt_set_window(ST_WIN_HOST, win_ctrl(1'b1, 0, 1'b0, 0, 1'b0, 1'b0), ST_HOST_MB, ST_HOST_MB,
                ST_HOST_MB + ST_REMAP_OFFSET);
  dt_set_window(ST_WIN_RING0, st_ring_win_ctrl(0, discard, ST_RING_PART), ST_RING0_MB, ST_RING0_MB,
                ST_RING0_MB + ST_REMAP_OFFSET);
  dt_set_window(ST_WIN_RING1, st_ring_win_ctrl(1, discard, ST_RING_PART), ST_RING1_MB,
                ST_RING1_MB + 1, ST_RING1_MB + ST_REMAP_OFFSET);
  dt_set_window(ST_WIN_REC, win_ctrl(1'b1, 0, 1'b0, ST_REC_PART, 1'b0, 1'b0), ST_REC_WIN_MB,
                ST_REC_WIN_MB, ST_REC_MB);
  commit_windows(10_000);
endtask

task automatic st_port_rec_enable(int port);
  reg_write(st_rec_regs(port) + 16'h04, 32'(st_rec_mb(port)));
  reg_write(st_rec_regs(port) + 16'h08, 32'h1);
  reg_write(st_rec_regs(port) + 16'h00, 32'h1 | (32'(ST_REC_PART) << 5));
endtask

task automatic st_rec_enable();
  st_port_rec_enable(0);
  st_rec_on = 1'b1;
endtask

task automatic st_setup(bit discard);
  hly_model_stash_on(1);
  st_setup_windows(discard);
  if (!st_rec_on) st_rec_enable();
endtask

// Set-up for a test of one port: port 0 alone, or both record rings
task automatic st_setup_port(int port, bit discard);
  if (port == 0) st_setup(discard);
  else st_setup_both(discard);
endtask

// Both ports: the windows above and the window of port 1's record ring in
// one commit, then both record rings enabled
task automatic st_setup_both(bit discard);
  hly_model_stash_on(1);
  dt_set_window(ST_WIN_REC1, win_ctrl(1'b1, 0, 1'b0, ST_REC_PART, 1'b0, 1'b0), ST_REC1_WIN_MB,
                ST_REC1_WIN_MB, ST_REC1_MB);
  st_setup_windows(discard);
  if (!st_rec_on) st_rec_enable();
  st_port_rec_enable(1);
endtask

// ----------------------------------------------------------------------------
// Bursts
// ----------------------------------------------------------------------------

function automatic int st_random_length();
  int roll;
  roll = pick(0, 99);
  if (roll < 30) return 64 * pick(1, 4);
  if (roll < 60) return 4096;
  return 64 * pick(1, 64);
endfunction

function automatic hly_stash_burst st_burst(int channel, logic [31:0] seq, int bytes);
  return make_stash_burst(channel, seq, bytes);
endfunction

// Register index of channel c of a port
function automatic int st_port_channel(int port, int channel);
  return PORT_CHANNELS * port + channel;
endfunction

function automatic void st_port_bubbles(int port, int unsigned percent);
  if (port == 0) u_stash.set_bubbles(percent);
  else u_stash1.set_bubbles(percent);
endfunction

task automatic st_send(hly_stash_burst burst);
  st_port_send(0, burst);
endtask

task automatic st_port_wait_sent(int port, longint limit, string what);
  longint start;
  start = cycle;
  while (st_port_pending(port) != 0) begin
    if (cycle - start > limit) begin
      tb_fail($sformatf(
              "%s: %0d bursts of port %0d not taken after %0d cycles (TREADY %b)",
              what,
              st_port_pending(
                  port
              ),
              port,
              limit,
              stash_tready[port]
              ));
      if (port == 0) u_stash.flush();
      else u_stash1.flush();
      return;
    end
    @(posedge clk);
  end
endtask

task automatic st_wait_sent(longint limit, string what);
  st_port_wait_sent(0, limit, what);
endtask

// Read a port's REC_PROD and tell the model which bursts have retired
task automatic st_port_poll_retired(int port, string what);
  logic [31:0] value;
  logic err;
  u_apb.read(st_rec_regs(port) + 16'h0C, value, err);
  if (err !== 1'b0) tb_fail($sformatf("%s: REC_PROD of port %0d answered PSLVERR", what, port));
  if (hly_model_stash_port_retired(port, int'(value), cycle) != 0) begin
    tb_fail($sformatf("%s: %s", what, hly_model_msg()));
  end
endtask

task automatic st_poll_retired(string what);
  st_port_poll_retired(0, what);
endtask

// Every burst sent to the port has its record acknowledged
task automatic st_port_wait_quiet(int port, longint limit, string what);
  longint start;
  st_port_wait_sent(port, limit, what);
  start = cycle;
  forever begin
    st_port_poll_retired(port, what);
    if (hly_model_stash_port_retired_count(port) == hly_model_stash_port_count(port)) return;
    if (cycle - start > limit) begin
      tb_fail($sformatf(
              "%s: %0d of %0d records of port %0d after %0d cycles",
              what,
              hly_model_stash_port_retired_count(
                  port
              ),
              hly_model_stash_port_count(
                  port
              ),
              port,
              limit
              ));
      return;
    end
    wait_cycles(20);
  end
endtask

task automatic st_wait_quiet(longint limit, string what);
  st_port_wait_quiet(0, limit, what);
endtask

// ----------------------------------------------------------------------------
// Read-back
// ----------------------------------------------------------------------------

function automatic string st_record_text(bit [511:0] rec);
  return $sformatf(
      "seq %0d ch %0d class %0d reason %0d ring %0d declared %0d received %0d lost %0d offset %0d crc %08h/%08h",
      rec[31:0],
      rec[35:32],
      rec[38:36],
      rec[47:40],
      rec[50:48],
      rec[159:128],
      rec[191:160],
      rec[223:192],
      rec[255:224],
      rec[287:256],
      rec[319:288]
  );
endfunction

// Host read of 64-byte lines, model-checked
task automatic st_read(addr_t addr, int lines, string what, output hly_axi_txn txn);
  txn = make_burst(1'b0, addr, 8'(2 * lines - 1), 3'd5, BURST_INCR, 6'(pick(0, 7)));
  host_push(st_reader, txn);
  st_host_txns.push_back(txn);
  dt_wait_done(txn, 20_000, what);
endtask

// Host address of a record slot, through the window of the port's record ring
function automatic addr_t st_record_addr(int port, int index);
  return {st_rec_win_mb(port), 20'h0} +
      addr_t'((hly_model_stash_port_record_la(port, index) << 6) -
              (longint'(st_rec_mb(port)) << 20));
endfunction

// Records of a port's bursts [first, last] read back and compared with the model
task automatic st_port_check_records(int port, int first, int last, string what);
  hly_axi_txn txn;
  bit [511:0] expected;
  bit [511:0] seen;
  addr_t addr;
  int mismatches = 0;
  for (int index = first; index <= last; index++) begin
    addr = st_record_addr(port, index);
    st_read(addr, 1, $sformatf("%s: record %0d", what, index), txn);
    if (!txn.done || txn.rdata.size() != 2) continue;
    hly_model_stash_port_record(port, index, expected);
    seen = {txn.rdata[1], txn.rdata[0]};
    if (txn.resp[0] != 2'b00 || txn.resp[1] != 2'b00 || seen != expected) begin
      mismatches++;
      if (mismatches <= 8) begin
        tb_fail($sformatf(
                "%s: record %0d at 0x%010h\n  read     %s\n  expected %s",
                what,
                index,
                addr,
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
  $display("%s: records %0d to %0d read back, %0d differ", what, first, last, mismatches);
endtask

task automatic st_check_records(int first, int last, string what);
  st_port_check_records(0, first, last, what);
endtask

// Lines [first, first+count) of a ring read back through its window
task automatic st_check_ring(int ring, int first, int count, string what);
  hly_axi_txn txn;
  longint entries;
  int line;
  int run;
  entries = hly_model_stash_ring(ring, RING_ENTRIES);
  line = first;
  while (count > 0) begin
    line = int'(longint'(line) % entries);
    run  = 64 - line % 64;
    if (run > count) run = count;
    st_read({st_ring_base[ring], 20'h0} + addr_t'(64 * line), run, $sformatf(
            "%s: ring %0d line %0d", what, ring, line), txn);
    line += run;
    count -= run;
  end
endtask

// The consumer of a ring reads what the visible producer passed and moves
// RING_CONS over it. Ring data between the pointers is checked by the model.
// The retirements of the ring's own port move its visible producer.
task automatic st_port_consume(int port, int ring, int limit_lines, string what);
  longint cons;
  longint vis;
  longint entries;
  longint lines;
  entries = hly_model_stash_ring(ring, RING_ENTRIES);
  st_port_poll_retired(port, what);
  cons  = hly_model_stash_ring(ring, RING_CONSUMER);
  vis   = hly_model_stash_ring(ring, RING_VISIBLE);
  lines = (vis[31] == cons[31]) ? vis[23:0] - cons[23:0] : entries - cons[23:0] + vis[23:0];
  if (lines > limit_lines) begin
    st_check_ring(ring, int'(cons[23:0]), limit_lines / 2, what);
    st_check_ring(ring, int'((cons[23:0] + lines - limit_lines / 2) % entries), limit_lines / 2,
                  what);
  end else if (lines > 0) begin
    st_check_ring(ring, int'(cons[23:0]), int'(lines), what);
  end
  reg_write(16'h410 + 16'(32 * ring), 32'(vis));
endtask

task automatic st_consume(int ring, int limit_lines, string what);
  st_port_consume(0, ring, limit_lines, what);
endtask

// Pointers, E of every channel, and the class and loss counters
task automatic st_check_regs(string what);
  logic [31:0] value;
  reg_write(16'h800, 32'h1);
  for (int ring = 0; ring < RINGS; ring++) begin
    reg_read(16'h40C + 16'(32 * ring), value);
    reg_read(16'h410 + 16'(32 * ring), value);
    reg_read(16'h418 + 16'(32 * ring), value);
    reg_read(16'h41C + 16'(32 * ring), value);
  end
  for (int port = 0; port < STASH_PORTS; port++) reg_read(st_rec_regs(port) + 16'h0C, value);
  for (int channel = 0; channel < CHANNELS; channel++) begin
    reg_read(16'h608 + 16'(16 * channel), value);
    for (int cls = 0; cls < 5; cls++) begin
      reg_read(st_class_addr(channel, cls), value);
      reg_read(st_class_addr(channel, cls) + 16'h4, value);
    end
  end

  // Watermark causes from the quiet fill levels
  reg_write(16'h020, 32'h001C_0000);
  wait_cycles(4);
  reg_read(16'h020, value);
  if (value[18] !== 1'(hly_model_stash_ring_wmark())) begin
    tb_fail($sformatf("%s: INT_CAUSE.RING_WMARK %b, expected %0d", what, value[18],
                      hly_model_stash_ring_wmark()));
  end
  for (int port = 0; port < STASH_PORTS; port++) begin
    if (value[19+port] !== (hly_model_stash_port_rec(port, 2) != 0 &&
                            hly_model_stash_port_rec(port, 0) >= hly_model_stash_port_rec(port, 1))) begin
      tb_fail($sformatf("%s: INT_CAUSE bit %0d %b with %0d records of port %0d at watermark %0d",
                        what, 19 + port, value[19+port], hly_model_stash_port_rec(port, 0), port,
                        hly_model_stash_port_rec(port, 1)));
    end
  end
  $display("%s: registers compared at cycle %0d", what, cycle);
endtask

// The error log against the stash's and the registers' entries in the model
task automatic st_check_errlog(string what);
  logic [31:0] value;
  logic err;
  logic [15:0] regs[4] = '{16'h030, 16'h034, 16'h038, 16'h03C};

  // An error reaches the log a few cycles after the response that caused it
  wait_cycles(20);
  for (int which = 0; which < 4; which++) begin
    u_apb.read(regs[which], value, err);
    if (value !== 32'(hly_model_stash_errlog(which))) begin
      tb_fail($sformatf(
              "%s: error log register 0x%03h reads 0x%08h, expected 0x%08h",
              what,
              regs[which],
              value,
              hly_model_stash_errlog(
                  which
              )
              ));
    end
  end
endtask

task automatic st_errlog_clear();
  reg_write(16'h03C, 32'h0);
  reg_write(16'h020, 32'hFFFF_FFFF);
endtask

// Class and reason counts of a port's bursts [first, last] by the model
function automatic string st_summary_port(int port, int first, int last);
  int by_class[5];
  int by_reason[11];
  string text;
  for (int index = first; index <= last; index++) begin
    by_class[hly_model_stash_port_field(port, index, FIELD_CLASS)]++;
    by_reason[hly_model_stash_port_field(port, index, FIELD_REASON)]++;
  end
  text = "classes";
  foreach (by_class[k]) text = {text, $sformatf(" %0d", by_class[k])};
  text = {text, ", reasons"};
  foreach (by_reason[k]) text = {text, $sformatf(" %0d", by_reason[k])};
  return text;
endfunction

function automatic string st_summary(int first, int last);
  return st_summary_port(0, first, last);
endfunction

function automatic void st_finish_report();
  u_stash.report();
  u_stash1.report();
endfunction
