// ============================================================================
// random.svh : random host traffic on every port against the model
// ============================================================================

// Address regions of the random traffic
typedef enum int {
  REGION_NORMAL,
  REGION_NORMAL_COLD,
  REGION_BYPASS,
  REGION_ISO,
  REGION_DISCARD,
  REGION_UNCACHED,
  REGION_POISON,
  REGION_OVERLAP,
  REGION_COMMIT,
  REGION_ENABLE,
  REGION_DECERR,
  REGION_HOT,
  REGION_HOT_BYPASS,
  REGION_HOT_ISO,
  REGIONS
} region_e;

// Host base, bytes used and weight of each region
addr_t region_base[REGIONS];
addr_t region_bytes[REGIONS];
int unsigned region_weight[REGIONS];

function automatic void random_regions();
  region_base[REGION_NORMAL]        = 40'h00_0010_0000;
  region_bytes[REGION_NORMAL]       = 'h1_0000;
  region_weight[REGION_NORMAL]      = 24;
  region_base[REGION_NORMAL_COLD]   = 40'h00_0010_0000;
  region_bytes[REGION_NORMAL_COLD]  = 'hC_0000;
  region_weight[REGION_NORMAL_COLD] = 8;
  region_base[REGION_BYPASS]        = 40'h00_0020_0000;
  region_bytes[REGION_BYPASS]       = 'h1_0000;
  region_weight[REGION_BYPASS]      = 8;
  region_base[REGION_ISO]           = 40'h00_0030_0000;
  region_bytes[REGION_ISO]          = 'h1_0000;
  region_weight[REGION_ISO]         = 8;
  region_base[REGION_DISCARD]       = 40'h00_0040_0000;
  region_bytes[REGION_DISCARD]      = 'h4000;
  region_weight[REGION_DISCARD]     = 5;
  region_base[REGION_UNCACHED]      = 40'h00_0050_0000;
  region_bytes[REGION_UNCACHED]     = 'h8000;
  region_weight[REGION_UNCACHED]    = 10;
  region_base[REGION_POISON]        = 40'h00_0060_0000;
  region_bytes[REGION_POISON]       = 'h8000;
  region_weight[REGION_POISON]      = 6;
  region_base[REGION_OVERLAP]       = 40'h00_0070_0000;
  region_bytes[REGION_OVERLAP]      = 'h30_0000;
  region_weight[REGION_OVERLAP]     = 10;
  region_base[REGION_COMMIT]        = 40'h00_00A0_0000;
  region_bytes[REGION_COMMIT]       = 'h4000;
  region_weight[REGION_COMMIT]      = 8;
  region_base[REGION_ENABLE]        = 40'h00_00B0_0000;
  region_bytes[REGION_ENABLE]       = 'h4000;
  region_weight[REGION_ENABLE]      = 5;
  region_base[REGION_DECERR]        = 40'h00_00C0_0000;
  region_bytes[REGION_DECERR]       = 'h4000;
  region_weight[REGION_DECERR]      = 3;

  // Eight lines that every host reaches through three aliasing windows
  region_base[REGION_HOT]           = 40'h00_0010_F000;
  region_bytes[REGION_HOT]          = 'h200;
  region_weight[REGION_HOT]         = 6;
  region_base[REGION_HOT_BYPASS]    = 40'h00_0020_F000;
  region_bytes[REGION_HOT_BYPASS]   = 'h200;
  region_weight[REGION_HOT_BYPASS]  = 3;
  region_base[REGION_HOT_ISO]       = 40'h00_0030_F000;
  region_bytes[REGION_HOT_ISO]      = 'h200;
  region_weight[REGION_HOT_ISO]     = 3;
endfunction

function automatic region_e random_region();
  int unsigned total = 0;
  int unsigned roll;
  for (int r = 0; r < REGIONS; r++) total += region_weight[r];
  roll = pick(0, total - 1);
  for (int r = 0; r < REGIONS; r++) begin
    if (roll < region_weight[r]) return region_e'(r);
    roll -= region_weight[r];
  end
  return REGION_NORMAL;
endfunction

// Overlapping windows span three MiB, so only the first 16 KiB of each is used
function automatic addr_t region_low(region_e region);
  if (region == REGION_OVERLAP) return region_base[region] + addr_t'(pick(0, 2)) * 40'h10_0000;
  return region_base[region];
endfunction

function automatic addr_t region_span(region_e region);
  if (region == REGION_OVERLAP) return 'h4000;
  return region_bytes[region];
endfunction

// Windows of the random traffic, before the commits that change 8 and 9
task automatic random_windows();
  set_window(0, win_ctrl(1'b1, 0, 1'b0, 0, 1'b0, 1'b0), 20'h001, 20'h001, 20'h101);
  set_window(1, win_ctrl(1'b1, 2, 1'b0, 0, 1'b0, 1'b0), 20'h002, 20'h002, 20'h101);
  set_window(2, win_ctrl(1'b1, 0, 1'b1, 1, 1'b1, 1'b0), 20'h003, 20'h003, 20'h101);
  set_window(3, win_ctrl(1'b1, 0, 1'b0, 2, 1'b0, 1'b1), 20'h004, 20'h004, 20'h104);
  set_window(4, win_ctrl(1'b0, 0, 1'b0, 0, 1'b0, 1'b0), 20'h005, 20'h005, 20'h180);
  set_window(5, win_ctrl(1'b1, 0, 1'b0, 0, 1'b0, 1'b0), 20'h006, 20'h006, 20'h106);
  set_window(6, win_ctrl(1'b1, 0, 1'b0, 3, 1'b0, 1'b0), 20'h007, 20'h008, 20'h110);
  set_window(7, win_ctrl(1'b1, 0, 1'b0, 0, 1'b1, 1'b0), 20'h008, 20'h009, 20'h120);
  set_window(8, win_ctrl(1'b1, 0, 1'b0, 0, 1'b0, 1'b0), 20'h00A, 20'h00A, 20'h130);
  commit_windows(10_000);
endtask

// Read back every shadow and active window against the model
task automatic random_check_windows();
  logic [31:0] value;
  for (int w = 0; w < WINDOWS; w++) begin
    for (int reg_index = 0; reg_index < 4; reg_index++) begin
      reg_read(16'h100 + 16'(16 * w + 4 * reg_index), value);
      reg_read(16'h200 + 16'(16 * w + 4 * reg_index), value);
    end
  end
endtask

task automatic random_host(int h, int unsigned txns, int unsigned fault_pct,
                           int unsigned wlast_pct);
  for (int unsigned i = 0; i < txns; i++) begin
    hly_axi_txn txn;
    region_e region;
    fault_e fault;
    bit write;
    addr_t low;
    while (host_queued(h) >= 4) @(posedge clk);
    region = random_region();
    write  = pick(0, 1);
    fault  = FAULT_NONE;
    if (pick(0, 999) < fault_pct * 10) fault = fault_e'(pick(FAULT_WRAP_LEN, FAULT_BURST_TYPE));
    else if (write && pick(0, 999) < wlast_pct * 10) begin
      fault = fault_e'(pick(FAULT_WLAST_EARLY, FAULT_WLAST_LATE));
    end
    low = region_low(region);
    txn = random_burst(write, low, low + region_span(region) - 1, fault);
    host_push(h, txn);
  end
endtask

// Two commits while traffic runs: window 8 moves and turns bypass, window 9
// appears, then both go back
task automatic random_commits(int unsigned txns);
  while (g_host[0].u_host.reads_done + g_host[0].u_host.writes_done < txns / 3) @(posedge clk);
  set_window(8, win_ctrl(1'b1, 2, 1'b0, 0, 1'b0, 1'b0), 20'h00A, 20'h00A, 20'h131);
  set_window(9, win_ctrl(1'b1, 0, 1'b0, 4, 1'b0, 1'b0), 20'h00B, 20'h00B, 20'h132);
  commit_windows(100_000);
  random_check_windows();

  while (g_host[0].u_host.reads_done + g_host[0].u_host.writes_done < 2 * txns / 3) begin
    @(posedge clk);
  end
  set_window(8, win_ctrl(1'b1, 0, 1'b0, 0, 1'b0, 1'b0), 20'h00A, 20'h00A, 20'h130);
  reg_write(16'h190, 32'h0);
  commit_windows(100_000);
  random_check_windows();
endtask

task automatic test_random();
  int unsigned txns = 300;
  int unsigned fault_pct = 2;
  int unsigned wlast_pct = 1;
  int unsigned rready_pct = 70;
  int unsigned bready_pct = 70;
  int unsigned late_w_pct = 10;
  int unsigned mem_errors = 1;
  int unsigned outstanding = 24;
  int unsigned seen;
  int unsigned count;

  void'($value$plusargs("TXNS=%d", txns));
  void'($value$plusargs("FAULT_PCT=%d", fault_pct));
  void'($value$plusargs("WLAST_PCT=%d", wlast_pct));
  void'($value$plusargs("RREADY_PCT=%d", rready_pct));
  void'($value$plusargs("BREADY_PCT=%d", bready_pct));
  void'($value$plusargs("LATE_W_PCT=%d", late_w_pct));
  void'($value$plusargs("MEM_ERR=%d", mem_errors));
  void'($value$plusargs("OUTSTANDING=%d", outstanding));
  void'($value$plusargs("FIXED_PCT=%d", fixed_percent));

  random_regions();
  random_windows();
  random_check_windows();

  // Memory errors in translated addresses: the uncached window maps to
  // 0x180 MiB and the poison window to 0x106 MiB
  if (mem_errors != 0) begin
    mem_rd_err(40'h00_1800_0000, 40'h00_1800_0FFF, 2'b10);
    mem_rd_err(40'h00_1800_1000, 40'h00_1800_1FFF, 2'b11);
    mem_wr_err(40'h00_1800_2000, 40'h00_1800_2FFF, 2'b10);
    mem_wr_err(40'h00_1800_3000, 40'h00_1800_3FFF, 2'b11);
    mem_rd_err(40'h00_1060_0000, 40'h00_1060_0FFF, 2'b10);
    mem_rd_err(40'h00_1060_1000, 40'h00_1060_1FFF, 2'b11);
    mem_wr_err(40'h00_1060_2000, 40'h00_1060_2FFF, 2'b10);
  end

  hosts_backpressure(rready_pct, bready_pct);
  hosts_late_w(late_w_pct, 100);
  hosts_gaps(10, 10);
  hosts_outstanding(outstanding, outstanding);

  fork
    random_host(0, txns, fault_pct, wlast_pct);
    random_host(1, txns, fault_pct, wlast_pct);
    random_host(2, txns, fault_pct, wlast_pct);
    random_host(3, txns, fault_pct, wlast_pct);
    random_commits(txns);
  join
  hosts_wait_idle(200_000);

  // Traffic must have reached every slice
  seen  = hly_model_slices_seen();
  count = $countones(seen);
  $display("slices reached: %0d of %0d (mask 0x%02h)", count, SLICES, seen);
  if (count != SLICES) tb_fail($sformatf("traffic reached %0d of %0d slices", count, SLICES));
  $display(
      "model: %0d reads, %0d writes, %0d bytes checked (%0d undefined), %0d consumes, %0d uncached, %0d bypass",
      hly_model_stat(STAT_READS), hly_model_stat(STAT_WRITES), hly_model_stat(STAT_BYTES_CHECKED),
      hly_model_stat(STAT_BYTES_UNDEFINED), hly_model_stat(STAT_CONSUMES), hly_model_stat(
      STAT_UNCACHED), hly_model_stat(STAT_BYPASS));
endtask

initial begin
  if (test_selected("random")) begin
    wait_ready();
    test_random();
    finish_test();
  end
end
