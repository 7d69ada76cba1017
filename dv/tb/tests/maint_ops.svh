// ============================================================================
// maint_ops.svh : maintenance operations against the model and memory
// ============================================================================

// Regions A, B and C are 32 KiB each in partitions 0, 1 and 2, at host MiB
// 0x010 to 0x012 and translated MiB 0x110 to 0x112. Region D is uncached. In
// the test build each cacheable region of 32 KiB puts one line in every set of
// every slice, so the traffic never evicts. Larger regions make it evict.
// Region E is a bypass window over region A. With +MEM_ERR the top quarter of
// region C meets read errors and write errors in memory.
localparam int MO_REGIONS = 5;
localparam int MO_D = 3;
localparam int MO_E = 4;
localparam addr_t MO_HOST = 40'h00_0100_0000;
localparam addr_t MO_XLATE = 40'h00_1100_0000;
localparam addr_t MO_RANGE_FIRST = 40'h00_1100_1040;
localparam addr_t MO_RANGE_LAST = 40'h00_1100_5FFF;
localparam int MO_PART = 1;

// A range from the upper half of region C through the top of the address
// space and 0 to the lower half of region A
localparam int MO_WRAP = 4;

// Bytes of each cacheable region, set by +REGION_KB
addr_t mo_bytes = 'h8000;

// Traffic goes only outside the covered lines while set
bit mo_outside_only = 1'b0;
int mo_scope = MC_RANGE;
int mo_refusals = 0;

task automatic mo_windows();
  for (int r = 0; r < MO_D; r++) begin
    set_window(r, win_ctrl(1'b1, 0, 1'b0, r, 1'b0, 1'b0), 20'h010 + 20'(r), 20'h010 + 20'(r),
               20'h110 + 20'(r));
  end
  set_window(MO_D, win_ctrl(1'b0, 0, 1'b0, 0, 1'b0, 1'b0), 20'h013, 20'h013, 20'h180);
  set_window(MO_E, win_ctrl(1'b1, 2, 1'b0, 0, 1'b0, 1'b0), 20'h014, 20'h014, 20'h110);
  commit_windows(10_000);
endtask

function automatic addr_t mo_host_addr(int region, addr_t offset);
  return MO_HOST + addr_t'(region) * 40'h10_0000 + offset;
endfunction

function automatic addr_t mo_xlate(int region, addr_t offset);
  if (region == MO_D) return 40'h00_1800_0000 + offset;
  if (region == MO_E) return MO_XLATE + offset;
  return MO_XLATE + addr_t'(region) * 40'h10_0000 + offset;
endfunction

// Translated bounds of what an operation of the scope covers
function automatic void mo_cover(int scope, output addr_t first, output addr_t last);
  case (scope)
    MC_RANGE: begin
      first = MO_RANGE_FIRST;
      last  = MO_RANGE_LAST;
    end
    MC_PART: begin
      first = mo_xlate(MO_PART, 0);
      last  = mo_xlate(MO_PART, mo_bytes - 1);
    end
    MO_WRAP: begin
      first = mo_xlate(MO_D - 1, mo_bytes / 2);
      last  = mo_xlate(0, mo_bytes / 2 - 1);
    end
    default: begin
      first = mo_xlate(0, 0);
      last  = mo_xlate(MO_D - 1, mo_bytes - 1);
    end
  endcase
endfunction

function automatic bit mo_inside(int scope, addr_t line);
  addr_t first;
  addr_t last;
  mo_cover(scope, first, last);
  if (first > last) return line >= first || line <= last;
  return line >= first && line <= last;
endfunction

// A random burst in a region, kept to one side of the covered lines while
// mo_outside_only is set
function automatic hly_axi_txn mo_random_txn();
  hly_axi_txn txn;
  addr_t first;
  addr_t last;
  addr_t low;
  addr_t high;
  int region;
  mo_cover(mo_scope, first, last);
  for (int attempt = 0; attempt < 64; attempt++) begin
    region = pick(0, MO_REGIONS - 1);
    low    = mo_host_addr(region, 0);
    high   = low + mo_bytes - 1;
    if (region == MO_D) high = low + 'h3FFF;
    if (mo_outside_only && region != MO_D) begin
      if (mo_scope == MC_ALL) continue;
      if (mo_scope == MC_PART && region == MO_PART) continue;
      if (mo_scope == MC_RANGE && (region == 0 || region == MO_E)) begin
        // the page below the range's first page
        low  = mo_host_addr(region, 0);
        high = low + 'hFFF;
      end
    end
    txn = random_burst(pick(0, 1), low, high, FAULT_NONE);
    return txn;
  end
  return random_burst(pick(0, 1), mo_host_addr(MO_D, 0), mo_host_addr(MO_D, 'h3FFF), FAULT_NONE);
endfunction

task automatic mo_host(int h, int count);
  for (int i = 0; i < count; i++) begin
    while (host_queued(h) >= 4) @(posedge clk);
    host_push(h, mo_random_txn());
  end
endtask

// A second START while the engine is busy is refused and changes nothing. It
// repeats the running command, so that a wrong acceptance does no harm.
task automatic mo_refuse_check(int op, int scope);
  logic [31:0] status;
  logic [31:0] cause;
  logic [31:0] before_cmd;
  logic [31:0] after_cmd;
  logic err;
  reg_read(16'h700, before_cmd);
  reg_read(16'h714, status);
  if (!status[0]) return;
  mc_apb_write(16'h700, mc_cmd(op, scope, MO_PART), err);
  reg_read(16'h020, cause);
  if (err !== 1'b1 && !cause[17]) begin
    tb_fail($sformatf("%s: START written while busy was not refused", mc_op_name(op, scope)));
  end else if (err === 1'b1) begin
    mo_refusals++;
    reg_read(16'h700, after_cmd);
    if (after_cmd[6:0] !== before_cmd[6:0]) begin
      tb_fail($sformatf(
              "refused MAINT_CMD changed the register from 0x%08h to 0x%08h", before_cmd, after_cmd
              ));
    end
  end
endtask

// Single-line reads of the given translated lines, quiet, and the hits and
// misses they made in every partition
task automatic mo_read_lines(addr_t lines[$], output longint hits, output longint misses);
  mc_count_t earlier[MC_PARTS];
  mc_count_t later[MC_PARTS];
  hly_axi_txn txn;
  addr_t host;
  mc_snapshot(earlier);
  foreach (lines[i]) begin
    host = MO_HOST + (lines[i] - MO_XLATE);
    txn  = make_burst(1'b0, host, 8'd1, 3'd5, BURST_INCR, 6'(i % 8));
    host_push(i % HOSTS, txn);
    while (host_queued(i % HOSTS) >= 4) @(posedge clk);
  end
  hosts_wait_idle(100_000);
  mc_snapshot(later);
  hits   = 0;
  misses = 0;
  for (int p = 0; p < MC_PARTS; p++) begin
    hits += later[p].hit - earlier[p].hit;
    misses += later[p].miss - earlier[p].miss;
  end
endtask

// Lines of region C that meet memory errors
bit mo_mem_err = 1'b0;

function automatic bit mo_err_line(addr_t line);
  return mo_mem_err && line >= mo_xlate(2, 'h6000) && line <= mo_xlate(2, 'h7FFF);
endfunction

// Every line of the covered part of the cacheable regions
function automatic void mo_covered_lines(int scope, output addr_t lines[$]);
  addr_t first;
  addr_t last;
  mo_cover(scope, first, last);
  lines.delete();
  for (int r = 0; r < MO_D; r++) begin
    for (addr_t offset = 0; offset < mo_bytes; offset += 64) begin
      if (mo_inside(scope, mo_xlate(r, offset))) begin
        lines.push_back(mo_xlate(r, offset));
      end
    end
  end
endfunction

// ----------------------------------------------------------------------------
// One operation under traffic
// ----------------------------------------------------------------------------

task automatic mo_under_traffic(int op, int scope, int txns);
  addr_t first;
  addr_t last;
  addr_t lines[$];
  longint hold;
  longint started;
  longint done;
  longint hits;
  longint misses;
  mc_count_t counts[MC_PARTS];
  string what;
  what = {mc_op_name(op, scope), " under traffic"};
  mo_scope = scope;
  mo_outside_only = 1'b0;
  mo_cover(scope, first, last);
  if (scope == MC_RANGE) mc_maint_range(first, last);

  fork
    mo_host(0, txns);
    mo_host(1, txns);
    mo_host(2, txns);
    mo_host(3, txns);
    begin
      while (g_host[0].u_host.reads_done + g_host[0].u_host.writes_done < txns / 3) begin
        @(posedge clk);
      end

      // A clean-invalidate must leave no covered line behind, so its traffic
      // moves away from the covered lines and those in flight finish first
      if (op == MC_CLEAN_INV) begin
        mo_outside_only = 1'b1;
        for (int h = 0; h < HOSTS; h++) begin
          while (host_queued(h) != 0) @(posedge clk);
        end
        hosts_wait_idle(100_000);
      end
      hold = hly_model_hold(cycle);
      mc_maint_start(op, scope, MO_PART, started);
      mo_refuse_check(op, scope);
      mc_maint_wait(200_000, done);
    end
  join
  hosts_wait_idle(200_000);

  // Lines written before START reached memory, at their value then or later
  if (op != MC_INVAL) void'(mc_image_check(hold, started, first, last, what));
  hly_model_release(hold, cycle);

  // No covered line stays behind a clean-invalidate
  if (op == MC_CLEAN_INV) begin
    mc_snapshot(counts);
    if (scope == MC_PART && counts[MO_PART].occ != 0) begin
      tb_fail($sformatf("%s: partition %0d holds %0d lines", what, MO_PART, counts[MO_PART].occ));
    end
    if (scope == MC_ALL) begin
      for (int p = 0; p < MC_PARTS; p++) begin
        if (counts[p].occ != 0) begin
          tb_fail($sformatf("%s: partition %0d holds %0d lines", what, p, counts[p].occ));
        end
      end
    end
    mo_covered_lines(scope, lines);
    mo_read_lines(lines, hits, misses);
    $display("%s: %0d covered lines read again, %0d hits, %0d misses", what, lines.size(), hits,
             misses);
    if (hits != 0) tb_fail($sformatf("%s: %0d covered lines still in the cache", what, hits));
  end
endtask

// ----------------------------------------------------------------------------
// One operation on known lines, with no traffic
// ----------------------------------------------------------------------------

// The cache is emptied, then `dirty` covered lines are written, `clean`
// covered lines read, and `outside` lines beyond the cover written.
task automatic mo_quiet(int op, int scope);
  addr_t first;
  addr_t last;
  addr_t covered[$];
  addr_t dirty_lines[$];
  addr_t clean_lines[$];
  addr_t outside_lines[$];
  addr_t all[$];
  addr_t line;
  hly_axi_txn txn;
  longint hits;
  longint misses;
  longint expect_kept;
  longint expect_occ;
  longint occ;
  mc_count_t earlier[MC_PARTS];
  mc_count_t later[MC_PARTS];
  logic [31:0] kept;
  string what;
  int index;
  what = {mc_op_name(op, scope), " on known lines"};
  mo_cover(scope, first, last);
  mc_maint(MC_CLEAN_INV, MC_ALL, 0, 200_000);

  // Distinct lines: 24 dirty and 24 clean inside, 8 dirty outside
  mo_covered_lines(scope, covered);
  covered.shuffle();
  for (int i = covered.size() - 1; i >= 0; i--) begin
    if (mo_err_line(covered[i])) covered.delete(i);
  end
  for (int i = 0; i < 24; i++) dirty_lines.push_back(covered[i]);
  for (int i = 24; i < 48; i++) clean_lines.push_back(covered[i]);
  while (scope != MC_ALL && outside_lines.size() < 8) begin
    line  = mo_xlate(pick(0, MO_D - 1), addr_t'(pick(0, int'(mo_bytes / 64) - 1)) * 64);
    index = 0;
    while (index < outside_lines.size() && outside_lines[index] != line) index++;
    if (!mo_inside(scope, line) && !mo_err_line(line) && index == outside_lines.size()) begin
      outside_lines.push_back(line);
    end
  end

  // Full-line and partial writes, and reads that install clean lines
  all = {dirty_lines, outside_lines};
  foreach (all[i]) begin
    txn = make_burst(1'b1, MO_HOST + (all[i] - MO_XLATE), 8'd1, 3'd5, BURST_INCR, 6'(i % 8));
    if (i % 3 == 0) txn.wstrb[1] = txn.wstrb[1] & STRB_W'($urandom);
    host_push(i % HOSTS, txn);
  end
  hosts_wait_idle(100_000);
  foreach (clean_lines[i]) begin
    txn =
        make_burst(1'b0, MO_HOST + (clean_lines[i] - MO_XLATE), 8'd1, 3'd5, BURST_INCR, 6'(i % 8));
    host_push(i % HOSTS, txn);
  end
  hosts_wait_idle(100_000);

  if (scope == MC_RANGE || scope == MO_WRAP) mc_maint_range(first, last);
  mc_snapshot(earlier);
  mc_maint(op, (scope == MO_WRAP) ? MC_RANGE : scope, MO_PART, 200_000);
  mc_snapshot(later);

  // The walk moves no hit or miss counter, and dropped lines leave the
  // occupancy counts
  expect_occ = outside_lines.size() + (op == MC_CLEAN_INV ? 0 : dirty_lines.size()) +
      (op == MC_CLEAN ? clean_lines.size() : 0);
  occ = 0;
  for (int p = 0; p < MC_PARTS; p++) begin
    occ += later[p].occ;
    if (later[p].hit != earlier[p].hit || later[p].miss != earlier[p].miss) begin
      tb_fail($sformatf("%s: partition %0d counters moved by the walk", what, p));
    end
  end
  if (occ != expect_occ) begin
    tb_fail($sformatf("%s: %0d lines held after the operation, expected %0d", what, occ, expect_occ
            ));
  end
  expect_kept = (op == MC_INVAL) ? dirty_lines.size() : 0;
  reg_read(16'h718, kept);
  if (longint'(kept) != expect_kept) begin
    tb_fail($sformatf("%s: MAINT_KEPT %0d, %0d dirty lines were covered", what, kept, expect_kept));
  end

  // Cleaned lines reached memory
  if (op != MC_INVAL) begin
    foreach (dirty_lines[i]) begin
      if (hly_model_line_check(
              longint'(dirty_lines[i] >> 6),
              hly_mem_img_pkg::mem_read_line(
                  dirty_lines[i]
              ),
              0,
              cycle
          ) != 0) begin
        tb_fail({what, ": ", hly_model_msg()});
      end
    end
  end

  // Clean keeps every line, invalidate keeps the dirty ones, clean-invalidate
  // keeps none. Lines outside stay.
  mo_read_lines(dirty_lines, hits, misses);
  $display("%s: dirty lines read again, %0d hits, %0d misses (MAINT_KEPT %0d)", what, hits, misses,
           kept);
  if (op == MC_CLEAN_INV ? hits != 0 : misses != 0) begin
    tb_fail($sformatf(
            "%s: covered dirty lines read again with %0d hits and %0d misses", what, hits, misses));
  end
  mo_read_lines(clean_lines, hits, misses);
  $display("%s: clean lines read again, %0d hits, %0d misses", what, hits, misses);
  if (op == MC_CLEAN ? misses != 0 : hits != 0) begin
    tb_fail($sformatf(
            "%s: covered clean lines read again with %0d hits and %0d misses", what, hits, misses));
  end
  if (outside_lines.size() != 0) begin
    mo_read_lines(outside_lines, hits, misses);
    if (misses != 0) begin
      tb_fail($sformatf("%s: %0d lines outside the cover were dropped", what, misses));
    end
  end
endtask

// A command with OP 0 or SCOPE 3 completes and changes no line: dirty lines
// stay dirty in the cache and memory keeps its old data
task automatic mo_no_change(int op, int scope);
  addr_t lines[$];
  hly_axi_txn txn;
  logic [31:0] kept;
  longint hits;
  longint misses;
  int in_memory = 0;
  string what;
  what = {mc_op_name(op, scope), " command"};
  mc_maint(MC_CLEAN_INV, MC_ALL, 0, 200_000);
  for (int i = 0; i < 16; i++) begin
    lines.push_back(mo_xlate(i % MO_D, addr_t'(64 * pick(0, int'('h6000 / 64) - 1))));
    txn = make_burst(1'b1, MO_HOST + (lines[i] - MO_XLATE), 8'd1, 3'd5, BURST_INCR, 6'(i % 8));
    host_push(i % HOSTS, txn);
  end
  hosts_wait_idle(100_000);

  // An invalidate first leaves MAINT_KEPT above 0
  mc_maint(MC_INVAL, MC_ALL, 0, 200_000);
  mc_maint(op, scope, 0, 10_000);
  reg_read(16'h718, kept);
  if (kept != 0) tb_fail($sformatf("%s: MAINT_KEPT %0d", what, kept));
  mem_writes_drain();
  foreach (lines[i]) begin
    if (hly_model_line_check(
            longint'(lines[i] >> 6), hly_mem_img_pkg::mem_read_line(lines[i]), 0, cycle
        ) == 0) begin
      in_memory++;
    end
  end
  mo_read_lines(lines, hits, misses);
  $display("%s: %0d of %0d written lines in memory, read again with %0d hits, %0d misses", what,
           in_memory, lines.size(), hits, misses);
  if (in_memory != 0 || misses != 0) tb_fail({what, ": lines were written back or dropped"});
endtask

task automatic test_maint_ops();
  int txns = 120;
  int region_kb = 32;
  void'($value$plusargs("TXNS=%d", txns));
  void'($value$plusargs("REGION_KB=%d", region_kb));
  mo_bytes   = addr_t'(region_kb) * 1024;
  mo_mem_err = $test$plusargs("MEM_ERR");
  if (mo_mem_err) begin
    mem_rd_err(mo_xlate(2, 'h6000), mo_xlate(2, 'h6FFF), 2'b10);
    mem_wr_err(mo_xlate(2, 'h7000), mo_xlate(2, 'h7FFF), 2'b10);
  end
  mo_windows();
  mem_write_checks_on();
  hosts_backpressure(90, 90);
  hosts_outstanding(16, 16);
  for (int scope = MC_RANGE; scope <= MC_ALL; scope++) begin
    for (int op = MC_CLEAN; op <= MC_CLEAN_INV; op++) begin
      mo_under_traffic(op, scope, txns);
      mo_quiet(op, scope);
    end
  end
  for (int op = MC_CLEAN; op <= MC_CLEAN_INV; op++) mo_quiet(op, MO_WRAP);
  mo_no_change(0, MC_ALL);
  mo_no_change(MC_CLEAN_INV, 3);
  if (mo_refusals == 0) tb_fail("no START was written while the engine was busy");
  $display("maint_ops: %0d START writes refused while busy", mo_refusals);
  mc_clean_all_check("maint_ops");
endtask

initial begin
  if (test_selected("maint_ops")) begin
    wait_ready();
    test_maint_ops();
    finish_test();
  end
end
