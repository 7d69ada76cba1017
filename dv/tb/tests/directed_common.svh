// ============================================================================
// directed_common.svh : shared helpers of the directed top-level tests
// ============================================================================

// ----------------------------------------------------------------------------
// Windows as the directed tests program them
// ----------------------------------------------------------------------------

logic [19:0] dt_win_base [WINDOWS];
logic [19:0] dt_win_limit[WINDOWS];
logic [19:0] dt_win_remap[WINDOWS];
bit          dt_win_en   [WINDOWS];

task automatic dt_set_window(int w, logic [31:0] ctrl, logic [19:0] base, logic [19:0] limit,
                             logic [19:0] remap);
  set_window(w, ctrl, base, limit, remap);
  dt_win_base[w]  = base;
  dt_win_limit[w] = limit;
  dt_win_remap[w] = remap;
  dt_win_en[w]    = ctrl[0];
endtask

function automatic void dt_forget_windows();
  for (int w = 0; w < WINDOWS; w++) dt_win_en[w] = 1'b0;
endfunction

// Translation through the lowest enabled window that holds the address
function automatic addr_t dt_xlate(addr_t addr);
  for (int w = 0; w < WINDOWS; w++) begin
    if (dt_win_en[w] && addr[39:20] >= dt_win_base[w] && addr[39:20] <= dt_win_limit[w]) begin
      return {addr[39:20] - dt_win_base[w] + dt_win_remap[w], addr[19:0]};
    end
  end
  return '1;
endfunction

// ----------------------------------------------------------------------------
// Reference image of translated bytes
// ----------------------------------------------------------------------------

// Bytes written by the test; every other byte holds the memory fill value
logic [7:0] dt_ref[addr_t];

// After a reset of the block, memory holds the only surviving data
bit dt_ref_from_memory = 1'b0;

function automatic logic [7:0] dt_ref_byte(addr_t translated);
  if (dt_ref.exists(translated)) return dt_ref[translated];
  if (dt_ref_from_memory) return hly_mem_img_pkg::mem_read_byte(translated);
  return hly_mem_img_pkg::mem_fill_byte(translated);
endfunction

// Address of byte lane `lane` in beat `beat`, or all ones when the lane is
// outside the transfer
function automatic addr_t dt_lane_addr(hly_axi_txn txn, int beat, int lane);
  addr_t address;
  bit [STRB_W-1:0] lanes;
  address = beat_addr(txn.addr, txn.len, txn.size, txn.burst, beat);
  lanes   = beat_lanes(address, txn.size);
  if (!lanes[lane]) return '1;
  return {address[ADDR_W-1:BUS_SIZE], BUS_SIZE'(lane)};
endfunction

// Apply the beats a write performs: up to AWLEN or an early WLAST
function automatic void dt_apply_write(hly_axi_txn txn);
  int performed;
  addr_t address;
  performed = int'(txn.len) + 1;
  if (txn.wlast_beat < int'(txn.len)) performed = txn.wlast_beat + 1;
  for (int beat = 0; beat < performed; beat++) begin
    for (int lane = 0; lane < STRB_W; lane++) begin
      address = dt_lane_addr(txn, beat, lane);
      if (address != '1 && txn.wstrb[beat][lane]) begin
        dt_ref[dt_xlate(address)] = txn.wdata[beat][8*lane+:8];
      end
    end
  end
endfunction

// Expected read data, taken from the reference at the moment of the call
class dt_expect;
  bit [DATA_W-1:0] data [$];
  bit [STRB_W-1:0] lanes[$];
endclass

function automatic dt_expect dt_snapshot(hly_axi_txn txn);
  dt_expect expected;
  addr_t address;
  bit [DATA_W-1:0] data;
  bit [STRB_W-1:0] lanes;
  expected = new();
  for (int beat = 0; beat <= int'(txn.len); beat++) begin
    data  = '0;
    lanes = '0;
    for (int lane = 0; lane < STRB_W; lane++) begin
      address = dt_lane_addr(txn, beat, lane);
      if (address != '1) begin
        data[8*lane+:8] = dt_ref_byte(dt_xlate(address));
        lanes[lane]     = 1'b1;
      end
    end
    expected.data.push_back(data);
    expected.lanes.push_back(lanes);
  end
  return expected;
endfunction

// Check a finished read: every beat answered `resp`, and OKAY beats match
function automatic int dt_check_read(hly_axi_txn txn, dt_expect expected, logic [1:0] resp,
                                     string what);
  int errors = 0;
  if (!txn.done || txn.rdata.size() != int'(txn.len) + 1) begin
    tb_fail($sformatf("%s: %0d of %0d beats returned", what, txn.rdata.size(), txn.len + 1));
    return 1;
  end
  for (int beat = 0; beat <= int'(txn.len); beat++) begin
    if (txn.resp[beat] !== resp) begin
      tb_fail($sformatf("%s: beat %0d RRESP %0d, expected %0d", what, beat, txn.resp[beat], resp));
      return 1;
    end
    if (resp != 2'b00) continue;
    for (int lane = 0; lane < STRB_W; lane++) begin
      if (expected.lanes[beat][lane] &&
          txn.rdata[beat][8*lane+:8] !== expected.data[beat][8*lane+:8]) begin
        tb_fail($sformatf(
                "%s: beat %0d byte 0x%010h reads 0x%02h, expected 0x%02h (%s)",
                what,
                beat,
                dt_lane_addr(
                    txn, beat, lane
                ),
                txn.rdata[beat][8*lane+:8],
                expected.data[beat][8*lane+:8],
                txn.describe()
                ));
        return 1;
      end
    end
  end
  return errors;
endfunction

function automatic void dt_check_bresp(hly_axi_txn txn, logic [1:0] resp, string what);
  if (!txn.done || txn.resp.size() == 0) tb_fail($sformatf("%s: no B response", what));
  else if (txn.resp[0] !== resp) begin
    tb_fail($sformatf("%s: BRESP %0d, expected %0d (%s)", what, txn.resp[0], resp, txn.describe()));
  end
endfunction

// ----------------------------------------------------------------------------
// Transactions
// ----------------------------------------------------------------------------

// A write of random data with random strobes on the legal lanes
function automatic hly_axi_txn dt_write_txn(addr_t addr, int len, int size, logic [1:0] burst,
                                            int id, int strobe_pct);
  hly_axi_txn txn;
  txn = make_burst(1'b1, addr, 8'(len), 3'(size), burst, 6'(id));
  if (strobe_pct != 0) begin
    foreach (txn.wstrb[beat]) begin
      if (pick(0, 99) < strobe_pct) txn.wstrb[beat] &= STRB_W'($urandom);
    end
  end
  return txn;
endfunction

// Beats and WLAST of a write: `sent` beats with WLAST on the last of them
function automatic void dt_set_wlast(hly_axi_txn txn, int sent);
  bit [DATA_W-1:0] data;
  while (txn.wdata.size() > sent) begin
    void'(txn.wdata.pop_back());
    void'(txn.wstrb.pop_back());
  end
  while (txn.wdata.size() < sent) begin
    for (int word = 0; word < DATA_W / 32; word++) data[32*word+:32] = $urandom;
    txn.wdata.push_back(data);
    txn.wstrb.push_back('1);
  end
  txn.wlast_beat = sent - 1;
endfunction

task automatic dt_wait_done(hly_axi_txn txn, longint limit, string what);
  longint start;
  start = cycle;
  while (!txn.done) begin
    if (cycle - start > limit) begin
      tb_fail($sformatf("%s: not complete after %0d cycles (%s)", what, limit, txn.describe()));
      return;
    end
    @(posedge clk);
  end
endtask

// Wait until the last W beat of a write has been taken
task automatic dt_wait_w_sent(hly_axi_txn txn, longint limit, string what);
  longint start;
  start = cycle;
  while (txn.w_sent < txn.wdata.size()) begin
    if (cycle - start > limit) begin
      tb_fail($sformatf("%s: W data not taken after %0d cycles", what, limit));
      return;
    end
    @(posedge clk);
  end
endtask

task automatic dt_wait_accepted(hly_axi_txn txn, longint limit, string what);
  longint start;
  start = cycle;
  while (txn.t_addr == 0 && !txn.done) begin
    if (cycle - start > limit) begin
      tb_fail($sformatf("%s: address not accepted after %0d cycles", what, limit));
      return;
    end
    @(posedge clk);
  end
endtask

function automatic void dt_mem_ready(int unsigned percent, int unsigned jitter);
  g_mem[0].u_mem.set_ready_rate(percent);
  g_mem[1].u_mem.set_ready_rate(percent);
  g_mem[0].u_mem.set_latency_jitter(jitter);
  g_mem[1].u_mem.set_latency_jitter(jitter);
endfunction

// ----------------------------------------------------------------------------
// Error log
// ----------------------------------------------------------------------------

task automatic dt_errlog_clear();
  reg_write(16'h03C, 32'h0);
  reg_write(16'h020, 32'hFFFF_FFFF);
endtask

task automatic dt_errlog_expect(int cause, int source, string what);
  logic [31:0] info;
  logic [31:0] count;
  logic [31:0] causes;
  reg_read(16'h030, info);
  reg_read(16'h03C, count);
  reg_read(16'h020, causes);
  if (!info[31] || info[4:0] != 5'(cause) || info[11:8] != 4'(source)) begin
    tb_fail($sformatf(
            "%s: ERRLOG_INFO 0x%08h, expected valid cause %0d source %0d", what, info, cause, source
            ));
  end
  if (count[30:0] == 0) tb_fail($sformatf("%s: ERRLOG_COUNT is 0", what));
  if (!causes[cause]) tb_fail($sformatf("%s: INT_CAUSE 0x%08h lacks bit %0d", what, causes, cause));
endtask

// ----------------------------------------------------------------------------
// Reset with accesses presented in the first cycle after it
// ----------------------------------------------------------------------------

// Readies and memory valids seen while the block must hold them low
longint dt_first_ready = -1;
string  dt_first_ready_what = "";
bit     dt_watch_ready = 1'b0;
bit     dt_rst_seen = 1'b0;

// First edges after reset at which each access was seen valid
longint dt_rst_rise = -1;
longint dt_first_ar              [HOSTS];
longint dt_first_aw              [HOSTS];
longint dt_first_psel = -1;

// Last completed STATUS read, by any caller, that saw INIT_DONE clear
longint dt_init_clear_seen = -1;

always @(posedge clk) begin
  string what;
  what = "";
  if (|host_awready) what = $sformatf("AWREADY 0x%h", host_awready);
  else if (|host_wready) what = $sformatf("WREADY 0x%h", host_wready);
  else if (|host_arready) what = $sformatf("ARREADY 0x%h", host_arready);
  else if (|mem_awvalid || |mem_arvalid || |mem_wvalid) what = "a memory port valid";
  else if (stash_tready) what = "TREADY";

  // Outputs are registered, so they are low from the first reset edge on
  if (!rst_n && dt_rst_seen && what != "") begin
    tb_fail($sformatf("%s while reset is asserted", what));
  end
  dt_rst_seen <= !rst_n;
  if (rst_n && dt_rst_seen) dt_rst_rise = cycle;
  if (dt_watch_ready && rst_n) begin
    for (int h = 0; h < HOSTS; h++) begin
      if (host_arvalid[h] && dt_first_ar[h] < 0) dt_first_ar[h] = cycle;
      if (host_awvalid[h] && dt_first_aw[h] < 0) dt_first_aw[h] = cycle;
    end
    if (apb_psel && dt_first_psel < 0) dt_first_psel = cycle;
    if (apb_psel && apb_penable && apb_pready && !apb_pwrite && apb_paddr == 16'h008 &&
        apb_prdata[0] === 1'b0) begin
      dt_init_clear_seen = cycle;
    end
  end
  if (dt_watch_ready && rst_n && what != "" && dt_first_ready < 0) begin
    dt_first_ready      = cycle;
    dt_first_ready_what = what;
  end
end

// Poll STATUS until INIT_DONE; returns the start cycle of the last read that
// still saw it clear
task automatic dt_poll_init_done(longint limit, output longint last_clear,
                                 output longint first_set);
  logic [31:0] status;
  logic err;
  longint start;
  longint issued;
  start      = cycle;
  last_clear = -1;
  first_set  = -1;
  forever begin
    issued = cycle;
    u_apb.read(16'h008, status, err);
    if (err !== 1'b0) tb_fail("STATUS read answered PSLVERR during the initialization walk");
    if (u_apb.last_waits != APB_WAITS) begin
      tb_fail($sformatf("STATUS read took %0d wait states after reset", u_apb.last_waits));
    end
    if (status[0]) begin
      first_set = cycle;
      return;
    end
    last_clear = issued;
    if (cycle - start > limit) begin
      tb_fail($sformatf("STATUS.INIT_DONE not set %0d cycles after reset", limit));
      return;
    end
  end
endtask

// First-cycle APB read of ID, started by dt_present_first_cycle
logic        [31:0] dt_id_value;
logic               dt_id_err;
int unsigned        dt_id_waits;
bit                 dt_id_done = 1'b0;

// Call between two edges, one cycle before the block leaves reset. The queued
// host transactions and an APB read of ID are presented in the first cycle
// after reset: the host BFMs named in `early` and the APB BFM leave their own
// reset one edge ahead of the block for that.
task automatic dt_present_first_cycle(bit [HOSTS-1:0] early, hly_axi_txn queued[HOSTS][$]);
  for (int h = 0; h < HOSTS; h++) foreach (queued[h][i]) host_push(h, queued[h][i]);
  if (early[0]) force g_host[0].u_host.i_rst_n = 1'b1;
  if (early[1]) force g_host[1].u_host.i_rst_n = 1'b1;
  if (early[2]) force g_host[2].u_host.i_rst_n = 1'b1;
  if (early[3]) force g_host[3].u_host.i_rst_n = 1'b1;
  force u_apb.i_rst_n = 1'b1;
  dt_id_done         = 1'b0;
  dt_first_ready     = -1;
  dt_init_clear_seen = -1;
  dt_first_psel      = -1;
  for (int h = 0; h < HOSTS; h++) begin
    dt_first_ar[h] = -1;
    dt_first_aw[h] = -1;
  end
  dt_watch_ready = 1'b1;
  fork
    begin
      logic [31:0] value;
      logic err;
      u_apb.read(16'h000, value, err);
      dt_id_value = value;
      dt_id_err   = err;
      dt_id_waits = u_apb.last_waits;
      dt_id_done  = 1'b1;
    end
    begin
      @(posedge clk);
      @(posedge clk);
      release g_host[0].u_host.i_rst_n;
      release g_host[1].u_host.i_rst_n;
      release g_host[2].u_host.i_rst_n;
      release g_host[3].u_host.i_rst_n;
      release u_apb.i_rst_n;
    end
  join_none
endtask

// Check of the first-cycle APB read of ID
task automatic dt_check_first_apb(string what);
  longint start;
  start = cycle;
  while (!dt_id_done && cycle - start < 100) @(posedge clk);
  if (!dt_id_done) tb_fail($sformatf("%s: first-cycle APB read did not complete", what));
  else if (dt_id_err !== 1'b0 || dt_id_value !== 32'h484C_5901 || dt_id_waits != APB_WAITS) begin
    tb_fail($sformatf(
            "%s: first-cycle APB read of ID gave 0x%08h, PSLVERR %b, %0d wait states",
            what,
            dt_id_value,
            dt_id_err,
            dt_id_waits
            ));
  end
endtask

// Reset length of the tests that take one, in rising edges with i_rst_n low
function automatic int unsigned dt_reset_cycles(int unsigned fallback);
  int unsigned cycles;
  if (!$value$plusargs("RESET_CYCLES=%d", cycles)) return fallback;
  if (cycles == 0) $fatal(1, "+RESET_CYCLES must be 1 or more");
  return cycles;
endfunction

function automatic void dt_flush_hosts(bit [HOSTS-1:0] hosts);
  if (hosts[0]) g_host[0].u_host.flush();
  if (hosts[1]) g_host[1].u_host.flush();
  if (hosts[2]) g_host[2].u_host.flush();
  if (hosts[3]) g_host[3].u_host.flush();
endfunction

// Reset of the early host BFMs alone, one edge ahead of the block
function automatic void dt_early_reset(bit [HOSTS-1:0] early);
  if (early[0]) force g_host[0].u_host.i_rst_n = 1'b0;
  if (early[1]) force g_host[1].u_host.i_rst_n = 1'b0;
  if (early[2]) force g_host[2].u_host.i_rst_n = 1'b0;
  if (early[3]) force g_host[3].u_host.i_rst_n = 1'b0;
endfunction

// R and B valids as the early host BFMs see them
function automatic void dt_mask_responses(bit [HOSTS-1:0] early, bit mask);
  if (mask) begin
    if (early[0]) force g_host[0].u_host.i_rvalid = 1'b0;
    if (early[1]) force g_host[1].u_host.i_rvalid = 1'b0;
    if (early[2]) force g_host[2].u_host.i_rvalid = 1'b0;
    if (early[3]) force g_host[3].u_host.i_rvalid = 1'b0;
    if (early[0]) force g_host[0].u_host.i_bvalid = 1'b0;
    if (early[1]) force g_host[1].u_host.i_bvalid = 1'b0;
    if (early[2]) force g_host[2].u_host.i_bvalid = 1'b0;
    if (early[3]) force g_host[3].u_host.i_bvalid = 1'b0;
  end else begin
    release g_host[0].u_host.i_rvalid;
    release g_host[1].u_host.i_rvalid;
    release g_host[2].u_host.i_rvalid;
    release g_host[3].u_host.i_rvalid;
    release g_host[0].u_host.i_bvalid;
    release g_host[1].u_host.i_bvalid;
    release g_host[2].u_host.i_bvalid;
    release g_host[3].u_host.i_bvalid;
  end
endfunction

// Assert reset at exactly `cycles` rising edges in the middle of whatever
// runs, dropping every open host transaction, and end it with the queued
// accesses presented in the first cycle after it
task automatic dt_reset_with_access(int unsigned cycles, bit [HOSTS-1:0] early,
                                    hly_axi_txn queued[HOSTS][$]);
  if (cycles <= 1) begin
    // A one-edge reset leaves the early BFMs no reset edge of their own
    // before they must present, so they take it one edge ahead of the block.
    // In the block's reset edge they are already out of reset and would see
    // R and B valids registered before it, so those are masked for that edge.
    @(negedge clk);
    dt_early_reset(early);
    @(posedge clk);
    dt_flush_hosts(early);
    rst_n <= 1'b0;
    @(negedge clk);
    dt_mask_responses(early, 1'b1);
    dt_present_first_cycle(early, queued);
    @(posedge clk);
    rst_n <= 1'b1;
    dt_flush_hosts(~early);
    u_stash.flush();
    u_stash1.flush();
    hly_model_forget();
    dt_forget_windows();
    @(negedge clk);
    dt_mask_responses(early, 1'b0);
    return;
  end

  rst_n <= 1'b0;
  @(posedge clk);
  dt_flush_hosts('1);
  u_stash.flush();
  u_stash1.flush();
  hly_model_forget();
  dt_forget_windows();
  repeat (cycles - 2) @(posedge clk);

  // Forces go on between edges, so that every BFM leaves reset at one edge
  @(negedge clk);
  dt_present_first_cycle(early, queued);
  @(posedge clk);
  rst_n <= 1'b1;
endtask

// The accesses of dt_present_first_cycle were valid at the first edge after
// reset, and no ready came before the end of the last STATUS read that saw
// INIT_DONE clear
function automatic void dt_check_first_cycle(bit [HOSTS-1:0] ar, bit [HOSTS-1:0] aw, string what);
  longint last_clear;
  last_clear = dt_init_clear_seen;
  if (last_clear < 0) tb_fail($sformatf("%s: no STATUS read saw INIT_DONE clear", what));
  for (int h = 0; h < HOSTS; h++) begin
    if (ar[h] && dt_first_ar[h] != dt_rst_rise) begin
      tb_fail($sformatf(
              "%s: host %0d AR first valid at %0d, reset ended at %0d",
              what,
              h,
              dt_first_ar[h],
              dt_rst_rise
              ));
    end
    if (aw[h] && dt_first_aw[h] != dt_rst_rise) begin
      tb_fail($sformatf(
              "%s: host %0d AW first valid at %0d, reset ended at %0d",
              what,
              h,
              dt_first_aw[h],
              dt_rst_rise
              ));
    end
  end
  if (dt_first_psel != dt_rst_rise) begin
    tb_fail($sformatf("%s: APB setup at %0d, reset ended at %0d", what, dt_first_psel, dt_rst_rise
            ));
  end
  if (dt_first_ready >= 0 && dt_first_ready < last_clear) begin
    tb_fail($sformatf(
            "%s: %s at cycle %0d, before STATUS read INIT_DONE clear at %0d",
            what,
            dt_first_ready_what,
            dt_first_ready,
            last_clear
            ));
  end
  $display("%s: reset ended at %0d, INIT_DONE clear at %0d, first ready %s at %0d", what,
           dt_rst_rise, last_clear, dt_first_ready_what, dt_first_ready);
endfunction
