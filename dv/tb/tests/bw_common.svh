// ============================================================================
// bw_common.svh : bandwidth regulation set-up, traffic and line counts
// ============================================================================

// ----------------------------------------------------------------------------
// Settings and address plan
// ----------------------------------------------------------------------------

localparam int BW_OFF = 0;
localparam int BW_SOFT = 1;
localparam int BW_HARD = 2;
localparam int BW_OVERSHOOT_LINES = 24;
localparam int BW_PARTS = 8;
localparam int BW_REFILL_ONE = 4096;

// Partitions A and B, the ring of the stash traffic and a spare
localparam int BW_PART_A = 4;
localparam int BW_PART_B = 5;
localparam int BW_PART_RING = 3;
localparam int BW_PART_C = 6;

// Windows 0 to 3 belong to the stash helpers
localparam int BW_WIN_A = 8;
localparam int BW_WIN_B = 9;
localparam int BW_WIN_A_UNC = 10;
localparam int BW_WIN_C = 11;
localparam int BW_WIN_RING = 12;
localparam int BW_WIN_C_BYPASS = 13;

// Host and translated MiB of each window
localparam logic [19:0] BW_A_MB = 20'h100;
localparam logic [19:0] BW_A_XMB = 20'h400;
localparam int BW_A_MBS = 128;
localparam logic [19:0] BW_B_MB = 20'h200;
localparam logic [19:0] BW_B_XMB = 20'h600;
localparam int BW_B_MBS = 128;
localparam logic [19:0] BW_A_UNC_MB = 20'h180;
localparam logic [19:0] BW_A_UNC_XMB = 20'h480;
localparam logic [19:0] BW_C_MB = 20'h300;
localparam logic [19:0] BW_C_XMB = 20'h700;
localparam logic [19:0] BW_C_BYPASS_MB = 20'h310;
localparam logic [19:0] BW_C_BYPASS_XMB = 20'h710;
localparam logic [19:0] BW_RING_MB = 20'h040;
localparam logic [19:0] BW_RING_XMB = 20'h840;
localparam int BW_RING_MBS = 16;
localparam int BW_RING = 2;

// ----------------------------------------------------------------------------
// Settings the test asks for
// ----------------------------------------------------------------------------

// With +BW_UNPROGRAMMED no BW_CTRL write reaches the block, which stays off as
// after reset, while every reference figure still follows these settings. A
// test that passes this way cannot tell a regulated block from an unregulated
// one.
bit          bw_unprogrammed = $test$plusargs("BW_UNPROGRAMMED");
logic [31:0] bw_ctrl_set[BW_PARTS];

initial begin
  foreach (bw_ctrl_set[p]) bw_ctrl_set[p] = '0;
  if (bw_unprogrammed) $display("bw: BW_CTRL writes skipped, regulation stays off");
end

// Refused writes change nothing: MODE 3, hard with RATE 0, BURST 0 unless off
function automatic bit bw_ctrl_legal(logic [31:0] value);
  if (value[1:0] == 2'd3) return 1'b0;
  if (value[1:0] == 2'd2 && value[13:2] == '0) return 1'b0;
  if (value[1:0] != 2'd0 && value[25:16] == '0) return 1'b0;
  return 1'b1;
endfunction

// ----------------------------------------------------------------------------
// Memory port counts by partition
// ----------------------------------------------------------------------------

// Translated MiB ranges and the partition whose traffic they carry
typedef struct {
  logic [19:0] lo;
  logic [19:0] hi;
  int          part;
  bit          uncached;
} bw_range_t;

bw_range_t bw_ranges[$];

// Lines charged at each port, counted from the handshakes: a fill or
// uncached read at its AR, a write-back line at its W beat and an uncached
// write piece at its AW
longint bw_rd_lines[MEM_PORTS][BW_PARTS];
longint bw_wr_lines[MEM_PORTS][BW_PARTS];
longint bw_unknown_lines = 0;

// AW handshakes and W bursts of each port, paired in order
typedef struct {
  int part;
  bit uncached;
} bw_aw_t;

bw_aw_t bw_aw_queue[MEM_PORTS][$];
int     bw_w_queue [MEM_PORTS][$];
int     bw_w_beats [MEM_PORTS];

// Reference read bucket of each port and partition in 1/4096 line, from the
// settings the model holds and the fills seen. A window opens when the bucket
// first falls to zero or below after it was armed and had been above zero,
// and counts the lines of the next bw_window cycles.
longint bw_bucket     [MEM_PORTS][BW_PARTS];
int     bw_charged    [MEM_PORTS][BW_PARTS];
int     bw_arm        [MEM_PORTS][BW_PARTS];
longint bw_empty_at   [MEM_PORTS][BW_PARTS];
longint bw_win_first  [MEM_PORTS][BW_PARTS];
longint bw_win_lines  [MEM_PORTS][BW_PARTS];
bit     bw_win_done   [MEM_PORTS][BW_PARTS];
longint bw_window = 20_000;

// Commits lift every hold while pending, and a test exempts a partition whose
// held fills take parked stash writes, because such fills are sent at once
bit     bw_commit_busy = 1'b0;
longint bw_over_cycles = 0;
bit     bw_hold_exempt [BW_PARTS];
int     bw_debt        [MEM_PORTS][BW_PARTS];
int     bw_debt_worst  [MEM_PORTS][BW_PARTS];
bit     bw_debt_failed [MEM_PORTS][BW_PARTS];

function automatic bit bw_held_mode(int part);
  return bw_ctrl_set[part][1:0] == 2'(BW_HARD) && !bw_commit_busy && !bw_hold_exempt[part];
endfunction

// Lines charged to a hard partition at a port while its reference read count,
// with every earlier line taken off, is zero or below. Only reads already past
// their sources when the hold arrived can be charged then, at most
// BW_OVERSHOOT_LINES of them.
function automatic void bw_overshoot_check(int m, int part);
  if (!bw_held_mode(part) || bw_bucket[m][part] > 0) return;
  bw_debt[m][part]++;
  if (bw_debt[m][part] > bw_debt_worst[m][part]) bw_debt_worst[m][part] = bw_debt[m][part];
  if (bw_debt[m][part] > BW_OVERSHOOT_LINES && !bw_debt_failed[m][part]) begin
    bw_debt_failed[m][part] = 1'b1;
    tb_fail($sformatf("bw: port %0d charged %0d lines of hard partition %0d with its read count at or below zero, limit %0d",
                      m, bw_debt[m][part], part, BW_OVERSHOOT_LINES));
  end
endfunction

function automatic void bw_arm_window(int part, longint cycles);
  bw_window = cycles;
  for (int m = 0; m < MEM_PORTS; m++) begin
    bw_arm[m][part]       = 1;
    bw_empty_at[m][part]  = -1;
    bw_win_done[m][part]  = 1'b0;
    bw_win_lines[m][part] = 0;
  end
endfunction

function automatic void bw_bucket_step(int m, int part);
  logic [31:0] ctrl;
  longint top;
  longint floor;
  ctrl  = bw_ctrl_set[part];
  top   = longint'(ctrl[25:16]) * BW_REFILL_ONE;
  floor = -(longint'(ctrl[25:16]) + BW_OVERSHOOT_LINES) * BW_REFILL_ONE;
  bw_bucket[m][part] += longint'(ctrl[13:2]);
  if (bw_bucket[m][part] > top) bw_bucket[m][part] = top;
  bw_bucket[m][part] -= longint'(bw_charged[m][part]) * BW_REFILL_ONE;
  if (bw_bucket[m][part] < floor) bw_bucket[m][part] = floor;
  bw_charged[m][part] = 0;
  if (!bw_held_mode(part) || bw_bucket[m][part] > 0) bw_debt[m][part] = 0;
  else bw_over_cycles++;

  // Window bookkeeping, with the lines counted earlier this cycle's fills
  if (bw_arm[m][part] == 1 && bw_bucket[m][part] > 0) bw_arm[m][part] = 2;
  if (bw_arm[m][part] == 2 && bw_bucket[m][part] <= 0) begin
    bw_arm[m][part]         = 0;
    bw_empty_at[m][part]    = cycle;
    bw_win_first[m][part]   = bw_rd_lines[m][part];
  end
  if (!bw_win_done[m][part] && bw_empty_at[m][part] >= 0 &&
      cycle == bw_empty_at[m][part] + bw_window) begin
    bw_win_lines[m][part] = bw_rd_lines[m][part] - bw_win_first[m][part];
    bw_win_done[m][part]  = 1'b1;
  end
endfunction

function automatic void bw_range(logic [19:0] lo, logic [19:0] hi, int part, bit uncached);
  bw_ranges.push_back('{lo, hi, part, uncached});
endfunction

function automatic int bw_part_of(addr_t translated, output bit uncached);
  uncached = 1'b0;
  foreach (bw_ranges[i]) begin
    if (translated[39:20] >= bw_ranges[i].lo && translated[39:20] <= bw_ranges[i].hi) begin
      uncached = bw_ranges[i].uncached;
      return bw_ranges[i].part;
    end
  end
  return -1;
endfunction

function automatic void bw_counts_clear();
  for (int m = 0; m < MEM_PORTS; m++) begin
    for (int p = 0; p < BW_PARTS; p++) begin
      bw_rd_lines[m][p] = 0;
      bw_wr_lines[m][p] = 0;
    end
    bw_aw_queue[m].delete();
    bw_w_queue[m].delete();
    bw_w_beats[m] = 0;
    for (int p = 0; p < BW_PARTS; p++) begin
      bw_bucket[m][p]      = 0;
      bw_charged[m][p]     = 0;
      bw_arm[m][p]         = 0;
      bw_empty_at[m][p]    = -1;
      bw_win_done[m][p]    = 1'b0;
      bw_debt[m][p]        = 0;
      bw_debt_worst[m][p]  = 0;
      bw_debt_failed[m][p] = 1'b0;
    end
  end
  bw_unknown_lines = 0;
endfunction

function automatic void bw_charge_rd(int m, int part);
  if (part < 0) begin
    bw_unknown_lines++;
    return;
  end
  bw_rd_lines[m][part]++;
  bw_charged[m][part]++;
  bw_overshoot_check(m, part);
endfunction

function automatic void bw_charge_wr(int m, int part, int lines);
  if (part < 0) bw_unknown_lines += lines;
  else bw_wr_lines[m][part] += lines;
endfunction

// A write-back burst is charged a line per beat, an uncached piece one line
function automatic void bw_pair_writes(int m);
  bw_aw_t aw;
  int beats;
  while (bw_aw_queue[m].size() != 0 && bw_w_queue[m].size() != 0) begin
    aw    = bw_aw_queue[m].pop_front();
    beats = bw_w_queue[m].pop_front();
    if (!aw.uncached) bw_charge_wr(m, aw.part, beats);
  end
endfunction

// A BW_CTRL write changes the register in the last cycle of its transfer. The
// reference takes it from the bus at the edge that ends that cycle, ahead of
// the step and the charges of the same edge, so it follows the block's own
// cycle whichever process the edge wakes first.
function automatic void bw_ctrl_watch();
  int part;
  if (bw_unprogrammed || !(apb_psel && apb_penable && apb_pready && apb_pwrite)) return;
  if (apb_paddr < 16'h0C0 || apb_paddr > 16'h0DC || apb_paddr[1:0] != 2'b00) return;
  if (apb_pstrb != 4'hF) return;
  part = int'(apb_paddr - 16'h0C0) / 4;
  if (bw_ctrl_legal(apb_pwdata)) bw_ctrl_set[part] = apb_pwdata & 32'h03FF_3FFF;
endfunction

always @(posedge clk) begin
  bit uncached;
  int part;
  if (!rst_n) begin
    bw_counts_clear();
    foreach (bw_ctrl_set[p]) bw_ctrl_set[p] = '0;
  end else begin
    bw_ctrl_watch();
    for (int m = 0; m < MEM_PORTS; m++) begin
      for (int p = 0; p < BW_PARTS; p++) bw_bucket_step(m, p);
      if (mem_arvalid[m] && mem_arready[m]) begin
        part = bw_part_of(mem_araddr[m], uncached);
        bw_charge_rd(m, part);
      end
      if (mem_awvalid[m] && mem_awready[m]) begin
        part = bw_part_of(mem_awaddr[m], uncached);
        bw_aw_queue[m].push_back('{part, uncached});
        if (uncached) bw_charge_wr(m, part, 1);
      end
      if (mem_wvalid[m] && mem_wready[m]) begin
        bw_w_beats[m]++;
        if (mem_wlast[m]) begin
          bw_w_queue[m].push_back(bw_w_beats[m]);
          bw_w_beats[m] = 0;
        end
      end
      bw_pair_writes(m);
    end
  end
end

function automatic longint bw_rd_total(int part);
  longint total = 0;
  for (int m = 0; m < MEM_PORTS; m++) total += bw_rd_lines[m][part];
  return total;
endfunction

// ----------------------------------------------------------------------------
// Registers
// ----------------------------------------------------------------------------

function automatic logic [31:0] bw_ctrl_value(int mode, int rate, int burst);
  return 32'(mode) | (32'(rate) << 2) | (32'(burst) << 16);
endfunction

// The model predicts PSLVERR of every write, and must keep the same value.
// The reference takes the write from the bus, and is checked a cycle after
// the transfer.
task automatic bw_write_ctrl(int part, logic [31:0] value);
  logic [31:0] expected;
  expected = bw_ctrl_legal(value) ? value & 32'h03FF_3FFF : bw_ctrl_set[part];
  if (bw_unprogrammed) begin
    bw_ctrl_set[part] = expected;
    return;
  end
  reg_write(16'h0C0 + 16'(4 * part), value);
  if (32'(hly_model_bw_ctrl(part)) != expected) begin
    tb_fail($sformatf("BW_CTRL %0d = 0x%08h written, model holds 0x%08h, expected 0x%08h", part,
                      value, hly_model_bw_ctrl(part), expected));
  end
  @(posedge clk);
  if (bw_ctrl_set[part] != expected) begin
    tb_fail($sformatf("BW_CTRL %0d = 0x%08h written, reference holds 0x%08h, expected 0x%08h",
                      part, value, bw_ctrl_set[part], expected));
  end
endtask

task automatic bw_set(int part, int mode, int rate, int burst);
  bw_write_ctrl(part, bw_ctrl_value(mode, rate, burst));
  $display("bw: cycle %0d partition %0d MODE %0d RATE %0d BURST %0d%s", cycle, part, mode, rate,
           burst, bw_unprogrammed ? " (not written)" : "");
endtask

task automatic bw_all_off();
  for (int p = 0; p < BW_PARTS; p++) bw_write_ctrl(p, 32'h0);
endtask

// MEM_RD_LINES and MEM_WR_LINES of every partition and port, from one snapshot
task automatic bw_read_counters(output longint rd[MEM_PORTS][BW_PARTS],
                                output longint wr[MEM_PORTS][BW_PARTS]);
  logic [31:0] lo;
  logic [31:0] hi;
  logic [15:0] addr;
  reg_write(16'h800, 32'h1);
  for (int p = 0; p < BW_PARTS; p++) begin
    for (int m = 0; m < MEM_PORTS; m++) begin
      addr = 16'hC00 + 16'(64 * p + 32 * m);
      reg_read(addr, lo);
      reg_read(addr + 16'h4, hi);
      rd[m][p] = {hi, lo};
      reg_read(addr + 16'h8, lo);
      reg_read(addr + 16'hC, hi);
      wr[m][p] = {hi, lo};
    end
  end
endtask

// Wait until no memory transaction is open, so that every charge is counted
task automatic bw_wait_memory_idle(longint limit, string what);
  longint start;
  int quiet;
  start = cycle;
  quiet = 0;
  while (quiet < 50) begin
    if (g_mem[0].u_mem.get_rd_outstanding() == 0 && g_mem[0].u_mem.get_wr_outstanding() == 0 &&
        g_mem[1].u_mem.get_rd_outstanding() == 0 && g_mem[1].u_mem.get_wr_outstanding() == 0 &&
        mem_arvalid == '0 && mem_awvalid == '0 && mem_wvalid == '0) begin
      quiet++;
    end else begin
      quiet = 0;
    end
    if (cycle - start > limit) begin
      tb_fail($sformatf("%s: memory ports not idle after %0d cycles", what, limit));
      return;
    end
    @(posedge clk);
  end
endtask

// Counters against the handshakes seen since reset, with the block idle
task automatic bw_check_counters(string what);
  longint rd[MEM_PORTS][BW_PARTS];
  longint wr[MEM_PORTS][BW_PARTS];
  int wrong = 0;
  bw_wait_memory_idle(200_000, what);
  bw_read_counters(rd, wr);
  if (bw_unknown_lines != 0) begin
    tb_fail($sformatf("%s: %0d memory lines outside every partition's range", what,
                      bw_unknown_lines));
  end
  for (int p = 0; p < BW_PARTS; p++) begin
    for (int m = 0; m < MEM_PORTS; m++) begin
      if (rd[m][p] != 0 || wr[m][p] != 0 || bw_rd_lines[m][p] != 0 || bw_wr_lines[m][p] != 0) begin
        $display("%s: partition %0d port %0d MEM_RD_LINES %0d (%0d seen) MEM_WR_LINES %0d (%0d seen)",
                 what, p, m, rd[m][p], bw_rd_lines[m][p], wr[m][p], bw_wr_lines[m][p]);
      end
      if (rd[m][p] != bw_rd_lines[m][p] || wr[m][p] != bw_wr_lines[m][p]) wrong++;
      if (bw_debt_worst[m][p] != 0) begin
        $display("%s: partition %0d port %0d at most %0d lines charged while hard and empty, limit %0d",
                 what, p, m, bw_debt_worst[m][p], BW_OVERSHOOT_LINES);
      end
    end
  end
  if (wrong != 0) begin
    tb_fail($sformatf("%s: %0d line counters differ from the lines seen at the memory ports", what,
                      wrong));
  end
endtask

// ----------------------------------------------------------------------------
// Windows
// ----------------------------------------------------------------------------

// A and B cacheable, A's uncached window, C cacheable and bypass, each with
// its own translated range
task automatic bw_windows();
  dt_set_window(BW_WIN_A, win_ctrl(1'b1, 0, 1'b0, BW_PART_A, 1'b0, 1'b0), BW_A_MB,
                BW_A_MB + 20'(BW_A_MBS - 1), BW_A_XMB);
  dt_set_window(BW_WIN_B, win_ctrl(1'b1, 0, 1'b0, BW_PART_B, 1'b0, 1'b0), BW_B_MB,
                BW_B_MB + 20'(BW_B_MBS - 1), BW_B_XMB);
  dt_set_window(BW_WIN_A_UNC, win_ctrl(1'b0, 0, 1'b0, BW_PART_A, 1'b0, 1'b0), BW_A_UNC_MB,
                BW_A_UNC_MB + 20'hF, BW_A_UNC_XMB);
  dt_set_window(BW_WIN_C, win_ctrl(1'b1, 0, 1'b0, BW_PART_C, 1'b0, 1'b0), BW_C_MB, BW_C_MB + 20'hF,
                BW_C_XMB);
  dt_set_window(BW_WIN_C_BYPASS, win_ctrl(1'b1, 2, 1'b0, BW_PART_C, 1'b0, 1'b0), BW_C_BYPASS_MB,
                BW_C_BYPASS_MB + 20'hF, BW_C_BYPASS_XMB);
  commit_windows(10_000);
  bw_ranges.delete();
  bw_range(BW_A_XMB, BW_A_XMB + 20'(BW_A_MBS - 1), BW_PART_A, 1'b0);
  bw_range(BW_B_XMB, BW_B_XMB + 20'(BW_B_MBS - 1), BW_PART_B, 1'b0);
  bw_range(BW_A_UNC_XMB, BW_A_UNC_XMB + 20'hF, BW_PART_A, 1'b1);
  bw_range(BW_C_XMB, BW_C_XMB + 20'hF, BW_PART_C, 1'b0);
  bw_range(BW_C_BYPASS_XMB, BW_C_BYPASS_XMB + 20'hF, BW_PART_C, 1'b0);
  bw_range(BW_RING_XMB, BW_RING_XMB + 20'(BW_RING_MBS - 1), BW_PART_RING, 1'b0);
  bw_range(ST_HOST_MB + ST_REMAP_OFFSET, ST_HOST_MB + ST_REMAP_OFFSET, 0, 1'b0);
  bw_range(ST_RING0_MB + ST_REMAP_OFFSET, ST_RING1_MB + ST_REMAP_OFFSET + 1, ST_RING_PART, 1'b0);
  bw_range(ST_REC_MB, ST_REC_MB, ST_REC_PART, 1'b0);
endtask

// ----------------------------------------------------------------------------
// Host traffic
// ----------------------------------------------------------------------------

// Generators run while their host's flag is set
bit bw_run[HOSTS];
hly_axi_txn bw_txns[HOSTS][$];

function automatic longint bw_host_beats(int h);
  case (h)
    0: return g_host[0].u_host.read_beats;
    1: return g_host[1].u_host.read_beats;
    2: return g_host[2].u_host.read_beats;
    default: return g_host[3].u_host.read_beats;
  endcase
endfunction

function automatic int unsigned bw_host_pending(int h);
  case (h)
    0: return g_host[0].u_host.pending();
    1: return g_host[1].u_host.pending();
    2: return g_host[2].u_host.pending();
    default: return g_host[3].u_host.pending();
  endcase
endfunction

function automatic void bw_host_outstanding(int h, int unsigned reads, int unsigned writes);
  case (h)
    0: g_host[0].u_host.set_outstanding(reads, writes);
    1: g_host[1].u_host.set_outstanding(reads, writes);
    2: g_host[2].u_host.set_outstanding(reads, writes);
    default: g_host[3].u_host.set_outstanding(reads, writes);
  endcase
endfunction

// Reads of lines never read earlier, `len` + 1 beats of 32 bytes each, one
// every `gap` cycles or as fast as the queue of `depth` allows. A paced host
// that falls behind does not catch up.
//
// The generators work on the falling edge. The host takes from its queue at
// the rising edge, and a push in that time step would be taken at that edge
// or the next, depending on which process the simulator runs first.
task automatic bw_stream(int h, addr_t first, int len, int stride, int gap, int depth);
  hly_axi_txn txn;
  addr_t addr;
  addr = first;
  @(negedge clk);
  while (bw_run[h]) begin
    while (host_queued(h) >= depth && bw_run[h]) @(negedge clk);
    if (!bw_run[h]) break;
    txn = make_burst(1'b0, addr, 8'(len), 3'd5, BURST_INCR, 6'(pick(0, 15)));
    host_push(h, txn);
    bw_txns[h].push_back(txn);
    addr += addr_t'(stride);
    repeat ((gap > 0) ? gap : 1) @(negedge clk);
  end
endtask

// Line reads at a 512-byte stride, keeping only lines of one slice
task automatic bw_column(int h, addr_t first, int slice, int depth);
  hly_axi_txn txn;
  addr_t addr;
  longint translated;
  addr = first;
  @(negedge clk);
  while (bw_run[h]) begin
    translated = hly_model_translate(longint'(addr));
    if (hly_model_slice_of(translated >> 6) == slice) begin
      while (host_queued(h) >= depth && bw_run[h]) @(negedge clk);
      if (!bw_run[h]) break;
      txn = make_burst(1'b0, addr, 8'd1, 3'd5, BURST_INCR, 6'(pick(0, 15)));
      host_push(h, txn);
      bw_txns[h].push_back(txn);
      @(negedge clk);
    end
    addr += 512;
  end
endtask

// Read beats of hosts in `mask` over the next `cycles`
task automatic bw_measure(bit [HOSTS-1:0] mask, longint cycles, output longint beats);
  longint earlier;
  earlier = 0;
  for (int h = 0; h < HOSTS; h++) if (mask[h]) earlier += bw_host_beats(h);
  wait_cycles(cycles);
  beats = -earlier;
  for (int h = 0; h < HOSTS; h++) if (mask[h]) beats += bw_host_beats(h);
endtask

// Mean and worst latency, AR handshake to last beat, of reads accepted in [from, to)
function automatic void bw_latency(int h, longint from, longint to, output real mean,
                                   output longint worst, output int count);
  longint sum = 0;
  worst = 0;
  count = 0;
  foreach (bw_txns[h][i]) begin
    hly_axi_txn txn = bw_txns[h][i];
    if (!txn.done || txn.t_addr < from || txn.t_addr >= to) continue;
    sum += txn.t_done - txn.t_addr;
    if (txn.t_done - txn.t_addr > worst) worst = txn.t_done - txn.t_addr;
    count++;
  end
  mean = (count == 0) ? 0.0 : real'(sum) / real'(count);
endfunction

// Stop the generators and let the reads finish with the regulator off
task automatic bw_stop_all(string what);
  for (int h = 0; h < HOSTS; h++) bw_run[h] = 1'b0;
  bw_all_off();
  hosts_wait_idle(100_000);
  $display("%s: hosts idle at cycle %0d", what, cycle);
endtask

// ----------------------------------------------------------------------------
// Stash traffic of target 1
// ----------------------------------------------------------------------------

bit bw_stash_run = 1'b0;
int bw_stash_bursts = 0;

// Record ring, ring 2 on its own window of the ring partition, channel 0
task automatic bw_stash_setup(int policy, int ring_mbs);
  st_setup(1'b0);
  dt_set_window(BW_WIN_RING, st_ring_win_ctrl(BW_RING, 1'b0, BW_PART_RING), BW_RING_MB,
                BW_RING_MB + 20'(ring_mbs - 1), BW_RING_XMB);
  commit_windows(10_000);
  st_ring(BW_RING, BW_RING_MB, ring_mbs, policy, 8'b0000_0001);
  st_channel(0, 0, 1'b1);
endtask

// 4 KiB bursts at 0.889 beats per cycle, 25.6 GB/s at 450 MHz
task automatic bw_stash_start();
  u_stash.set_pace(889);
  u_stash.count_stalls(1'b1);
  bw_stash_run = 1'b1;
  fork
    while (bw_stash_run) begin
      while (u_stash.pending() < 4) begin
        st_send(st_burst(0, 32'(bw_stash_bursts), 4096));
        bw_stash_bursts++;
      end
      @(posedge clk);
    end
  join_none
endtask

// Stop the bursts, then every record against the model
task automatic bw_stash_finish(string what);
  int stalls;
  int first_stall;
  bw_stash_run = 1'b0;
  st_wait_sent(50_000, what);
  stalls      = u_stash.stall_cycles;
  first_stall = u_stash.stall_first;
  u_stash.count_stalls(1'b0);
  $display("%s: %0d stash bursts, TREADY low with a beat waiting in %0d cycles", what,
           bw_stash_bursts, stalls);
  if (stalls != 0) begin
    tb_fail($sformatf("%s: stash port backpressured in %0d cycles, first at %0d", what, stalls,
                      first_stall));
  end
  st_wait_quiet(100_000, what);
  rc_check_records(0, hly_model_stash_count() - 1, what);
  if (rc_records_checked != hly_model_stash_count() || bw_stash_bursts == 0) begin
    tb_fail($sformatf("%s: %0d of %0d records compared", what, rc_records_checked,
                      hly_model_stash_count()));
  end
endtask

// ----------------------------------------------------------------------------
// Rate bound
// ----------------------------------------------------------------------------

// Lines a hard partition can send at a port in any window: a full bucket, the
// refill and the overshoot
function automatic real bw_rate_ceiling(longint cycles, int rate, int burst);
  return real'(rate) * real'(cycles) / real'(BW_REFILL_ONE) + real'(burst + BW_OVERSHOOT_LINES);
endfunction

function automatic void bw_ceiling_check(string what, int m, longint lines, longint cycles,
                                         int rate, int burst);
  real high;
  high = bw_rate_ceiling(cycles, rate, burst);
  $display("%s: port %0d sent %0d lines in %0d cycles at RATE %0d BURST %0d, at most %.1f", what,
           m, lines, cycles, rate, burst, high);
  if (real'(lines) > high) begin
    tb_fail($sformatf("%s: port %0d sent %0d lines, at most %.1f", what, m, lines, high));
  end
endfunction

// Lines a hard partition sends at a port in a window that starts with its
// bucket empty: at least 98% of RATE x cycles less two, at most RATE x cycles
// plus BURST and the overshoot
function automatic void bw_rate_check(string what, int m, longint lines, longint cycles,
                                      int rate, int burst);
  real allowed;
  real low;
  real high;
  allowed = real'(rate) * real'(cycles) / real'(BW_REFILL_ONE);
  low     = 0.98 * allowed - 2.0;
  high    = bw_rate_ceiling(cycles, rate, burst);
  $display("%s: port %0d sent %0d lines in %0d cycles at RATE %0d, RATE x cycles %.1f, bounds %.1f to %.1f (%.2f%% of RATE x cycles)",
           what, m, lines, cycles, rate, allowed, low, high, 100.0 * real'(lines) / allowed);
  if (real'(lines) < low || real'(lines) > high) begin
    tb_fail($sformatf("%s: port %0d sent %0d lines, bounds %.1f to %.1f", what, m, lines, low,
                      high));
  end
endfunction
