// ============================================================================
// maint_directed.svh : directed maintenance cases
// ============================================================================

// Window 0 maps host MiB 0x010 onwards to translated MiB 0x110 in partition 0
localparam addr_t MD_HOST = 40'h00_0100_0000;
localparam addr_t MD_XLATE = 40'h00_1100_0000;

task automatic md_window(int mib);
  set_window(0, win_ctrl(1'b1, 0, 1'b0, 0, 1'b0, 1'b0), 20'h010, 20'h010 + 20'(mib - 1), 20'h110);
  commit_windows(10_000);
endtask

function automatic addr_t md_host(addr_t translated);
  return MD_HOST + (translated - MD_XLATE);
endfunction

// Write one line, in full or with random strobes on its second half
task automatic md_write_line(int h, addr_t translated, bit partial);
  hly_axi_txn txn;
  txn = make_burst(1'b1, md_host(translated), 8'd1, 3'd5, BURST_INCR, 6'(h));
  if (partial) txn.wstrb[1] = txn.wstrb[1] & STRB_W'($urandom);
  host_push(h, txn);
endtask

// Lines [first, last] of every 4 KiB page written in full, spread over the hosts
task automatic md_fill(addr_t first, addr_t bytes);
  hly_axi_txn txn;
  int h;
  for (addr_t offset = 0; offset < bytes; offset += 4096) begin
    h = int'(offset[13:12]);
    while (host_queued(h) >= 4) @(posedge clk);
    txn = make_burst(1'b1, md_host(first + offset), 8'd127, 3'd5, BURST_INCR, 6'(offset[17:12]));
    host_push(h, txn);
  end
  hosts_wait_idle(2_000_000);
endtask

task automatic md_wait_done(hly_axi_txn txn, longint limit);
  longint start;
  start = cycle;
  while (!txn.done && cycle - start < limit) @(posedge clk);
  if (!txn.done) tb_fail($sformatf("%s not complete after %0d cycles", txn.describe(), limit));
endtask

// Memory holds the model's value of every given line now
function automatic void md_lines_in_memory(addr_t lines[$], string what);
  int failed = 0;
  mem_writes_drain();
  foreach (lines[i]) begin
    if (hly_model_line_check(
            longint'(lines[i] >> 6), hly_mem_img_pkg::mem_read_line(lines[i]), 0, cycle
        ) != 0) begin
      failed++;
      if (failed <= 4) tb_fail({what, ": ", hly_model_msg()});
    end
  end
  $display("%s: %0d lines compared with memory, %0d differ", what, lines.size(), failed);
endfunction

// Hits and misses of partition 0 for single-line reads of the given lines
task automatic md_read_lines(addr_t lines[$], output longint hits, output longint misses);
  mc_count_t  earlier[MC_PARTS];
  mc_count_t  later  [MC_PARTS];
  hly_axi_txn txn;
  mc_snapshot(earlier);
  foreach (lines[i]) begin
    while (host_queued(i % HOSTS) >= 4) @(posedge clk);
    txn = make_burst(1'b0, md_host(lines[i]), 8'd1, 3'd5, BURST_INCR, 6'(i % 8));
    host_push(i % HOSTS, txn);
  end
  hosts_wait_idle(100_000);
  mc_snapshot(later);
  hits   = later[0].hit - earlier[0].hit;
  misses = later[0].miss - earlier[0].miss;
endtask

// ----------------------------------------------------------------------------
// Every way of one set dirty, then a range clean
// ----------------------------------------------------------------------------

task automatic test_maint_ring_set();
  localparam int SLICE = 5;
  localparam int SET = 7;
  addr_t lines[$];
  addr_t neighbours[$];
  addr_t first;
  addr_t last;
  longint la;
  longint hits;
  longint misses;

  // Lines one tag apart in one set, with the low bits that bring them to the slice
  md_window(2);
  for (int tag = 0; tag < 16; tag++) begin
    for (int low = 0; low < int'(SLICES); low++) begin
      la = longint'(MD_XLATE >> 6) + longint'(tag) * longint'(SETS) * longint'(SLICES) +
          longint'(SET) * longint'(SLICES) + longint'(low);
      if (hly_model_slice_of(la) == SLICE) lines.push_back(addr_t'(la) << 6);
    end
  end
  if (lines.size() != 16) tb_fail($sformatf("found %0d lines of the set", lines.size()));
  first = lines[0];
  last  = lines[lines.size()-1] + 63;

  // Two rounds: clean keeps the lines, clean-invalidate drops them
  for (int round = 0; round < 2; round++) begin
    int op = (round == 0) ? MC_CLEAN : MC_CLEAN_INV;
    foreach (lines[i]) md_write_line(i % HOSTS, lines[i], i % 2);

    // Dirty neighbours in other sets of the range
    neighbours.delete();
    for (int i = 0; i < 8; i++) begin
      neighbours.push_back(first + addr_t'(pick(1, 4000)) * 64);
      md_write_line(i % HOSTS, neighbours[i], 1'b1);
    end
    hosts_wait_idle(100_000);
    mc_maint_range(first, last);
    mc_maint(op, MC_RANGE, 0, 100_000);
    md_lines_in_memory(lines, $sformatf("%s of one full set", mc_op_name(op, MC_RANGE)));
    md_lines_in_memory(neighbours, $sformatf("%s, other sets", mc_op_name(op, MC_RANGE)));
    md_read_lines(lines, hits, misses);
    $display("round %0d: the set read again, %0d hits, %0d misses", round, hits, misses);
    if (op == MC_CLEAN && misses != 0) tb_fail($sformatf("clean dropped %0d lines", misses));
    if (op == MC_CLEAN_INV && hits != 0)
      tb_fail($sformatf("clean-invalidate kept %0d lines", hits));
  end
  mem_writes_drain();
endtask

// ----------------------------------------------------------------------------
// Walks over lines with data errors
// ----------------------------------------------------------------------------

// The 16 lines one tag apart that fill one set of one slice
function automatic void md_set_lines(int slice, int set, output addr_t lines[$]);
  longint la;
  lines.delete();
  for (int tag = 0; tag < 16; tag++) begin
    for (int low = 0; low < int'(SLICES); low++) begin
      la = longint'(MD_XLATE >> 6) + longint'(tag) * longint'(SETS) * longint'(SLICES) +
          longint'(set) * longint'(SLICES) + longint'(low);
      if (hly_model_slice_of(la) == slice) lines.push_back(addr_t'(la) << 6);
    end
  end
endfunction

// Every way of one set dirty, then a clean or clean-invalidate of the range
// with one or two flipped bits in one word of every way. One bit is
// corrected and the line written back. Two bits lose the dirty bytes, so
// those lines are written without the model and must never reach memory.
task automatic md_ecc_round(int op, int flips, int slice, int set);
  addr_t lines[$];
  hly_axi_txn txn;
  hly_axi_txn reads[$];
  logic [31:0] value;
  logic [31:0] cause;
  logic [31:0] count;
  int word;
  int first_bit;
  int in_memory = 0;
  string what;
  what = $sformatf("%s with %0d flipped bits per way", mc_op_name(op, MC_RANGE), flips);
  md_set_lines(slice, set, lines);
  foreach (lines[i]) begin
    txn = make_burst(1'b1, md_host(lines[i]), 8'd1, 3'd5, BURST_INCR, 6'(i % 8));
    txn.model_on = flips == 1;
    host_push(i % HOSTS, txn);
  end
  hosts_wait_idle(100_000);
  reg_write(16'h03C, 32'h0);
  reg_write(16'h020, 32'h0000_0FFF);

  // One word of every way, the check bits included
  for (int way = 0; way < 16; way++) begin
    word = pick(0, 7);
    first_bit = pick(0, 1) ? 64 * word + pick(0, 62) : 512 + 8 * word + pick(0, 6);
    mc_flip(slice, set, way, first_bit);
    if (flips == 2) mc_flip(slice, set, way, first_bit + 1);
  end
  mc_maint_range(lines[0], lines[lines.size()-1] + 63);
  mc_maint(op, MC_RANGE, 0, 100_000);
  reg_read(16'h020, cause);
  reg_read(16'h03C, count);
  reg_read(16'h030, value);
  $display("%s: INT_CAUSE 0x%08h, ERRLOG_COUNT 0x%08h, ERRLOG_INFO 0x%08h", what, cause, count,
           value);

  if (flips == 1) begin
    md_lines_in_memory(lines, what);
    if (!cause[5]) tb_fail({what, ": ERR_ECC_CORR cause not set"});
    if (count != 0) tb_fail($sformatf("%s: %0d errors logged for corrected words", what, count));
    foreach (lines[i]) begin
      txn = make_burst(1'b0, md_host(lines[i]), 8'd1, 3'd5, BURST_INCR, 6'(i % 8));
      host_push(i % HOSTS, txn);
    end
    hosts_wait_idle(100_000);
  end else begin
    mem_writes_drain();
    foreach (lines[i]) begin
      for (int k = 0; k < 64; k++) begin
        if (hly_mem_img_pkg::mem_is_written(lines[i] + addr_t'(k))) in_memory++;
      end
    end
    if (in_memory != 0)
      tb_fail($sformatf("%s: %0d bytes of lost lines reached memory", what, in_memory));
    if (!cause[6]) tb_fail({what, ": ERR_ECC_UNCORR cause not set"});
    if (count[30:0] != 16) begin
      tb_fail($sformatf("%s: %0d errors logged for 16 uncorrectable lines", what, count[30:0]));
    end
    if (value[4:0] != 5'd6) tb_fail($sformatf("%s: first error cause %0d", what, value[4:0]));

    // Clean keeps the lines poisoned, clean-invalidate drops them and a
    // read fills from memory
    foreach (lines[i]) begin
      txn = make_burst(1'b0, md_host(lines[i]), 8'd1, 3'd5, BURST_INCR, 6'(i % 8));
      txn.model_on = 1'b0;
      host_push(i % HOSTS, txn);
      reads.push_back(txn);
    end
    hosts_wait_idle(100_000);
    foreach (reads[i]) begin
      logic [1:0] expected;
      expected = (op == MC_CLEAN) ? 2'b10 : 2'b00;
      if (reads[i].resp.size() == 0 || reads[i].resp[0] != expected) begin
        tb_fail($sformatf(
                "%s: read of line 0x%010h answered %0d, expected %0d",
                what,
                lines[i],
                reads[i].resp.size() ? reads[i].resp[0] : 2'bxx,
                expected
                ));
      end
    end
  end
endtask

task automatic test_maint_ecc();
  md_window(2);
  mem_write_checks_on();
  md_ecc_round(MC_CLEAN, 1, 2, 5);
  md_ecc_round(MC_CLEAN_INV, 1, 6, 9);
  md_ecc_round(MC_CLEAN, 2, 1, 17);
  md_ecc_round(MC_CLEAN_INV, 2, 4, 33);
  mc_maint(MC_CLEAN_INV, MC_ALL, 0, 100_000);
endtask

// ----------------------------------------------------------------------------
// Occupancy after uncorrectable tag entries
// ----------------------------------------------------------------------------

// Window 0 maps host MiB 0x010 to translated MiB 0x110 in partition 3, and
// window 1 maps host MiB 0x020 to the same memory in partition 0
localparam addr_t TD_HOST_P3 = 40'h00_0100_0000;
localparam addr_t TD_HOST_P0 = 40'h00_0200_0000;
localparam int TD_PART = 3;

task automatic td_tag_flip(int slice, int set, int way, int bit_index);
  slice_flip(HOOK_TAG, slice, set, way, bit_index);
endtask

// Reads of lines through one host base, waited for
task automatic td_read(addr_t host, addr_t lines[$]);
  hly_axi_txn txn;
  foreach (lines[i]) begin
    txn = make_burst(1'b0, host + (lines[i] - MD_XLATE), 8'd1, 3'd5, BURST_INCR, 6'(i % 8));
    host_push(i % HOSTS, txn);
  end
  hosts_wait_idle(100_000);
endtask

// A 17th line of the set, one tag above those of md_set_lines
function automatic addr_t td_next_line(int slice, int set);
  longint la;
  for (int low = 0; low < int'(SLICES); low++) begin
    la = longint'(MD_XLATE >> 6) + 64'd16 * longint'(SETS) * longint'(SLICES) +
        longint'(set) * longint'(SLICES) + longint'(low);
    if (hly_model_slice_of(la) == slice) return addr_t'(la) << 6;
  end
  tb_fail($sformatf("no line of tag 16 in set %0d of slice %0d", set, slice));
  return '0;
endfunction

function automatic void td_expect(mc_count_t counts[MC_PARTS], longint held[MC_PARTS],
                                  string what);
  for (int p = 0; p < MC_PARTS; p++) begin
    if (counts[p].occ != held[p]) begin
      tb_fail($sformatf("%s: PART_OCC[%0d] is %0d, %0d lines held", what, p, counts[p].occ,
                        held[p]));
    end
  end
  $display("%s: occupancy of partitions 0 and %0d: %0d, %0d", what, TD_PART, counts[0].occ,
           counts[TD_PART].occ);
endfunction

// One set of one slice filled with 16 clean lines of partition 3. Two flipped
// bits in the tag field of the given ways lose those lines at the next visit
// of the set, which is the first visit of a walk that also drops a line, or
// a lookup from partition 0 whose empty mask installs nothing.
task automatic td_round(int slice, int set, int lost, bit walk, string what);
  addr_t lines[$];
  addr_t other[$];
  mc_count_t counts[MC_PARTS];
  longint held[MC_PARTS];
  int ways[$];

  mc_maint(MC_CLEAN_INV, MC_ALL, 0, 100_000);
  mc_snapshot(counts);
  foreach (held[p]) held[p] = 0;
  td_expect(counts, held, {what, ", empty cache"});

  md_set_lines(slice, set, lines);
  td_read(TD_HOST_P3, lines);
  mc_snapshot(counts);
  held[TD_PART] = lines.size();
  td_expect(counts, held, {what, ", set filled"});

  for (int way = 0; way < 16; way++) ways.push_back(way);
  ways.shuffle();
  for (int k = 0; k < lost; k++) begin
    td_tag_flip(slice, set, ways[k], 0);
    td_tag_flip(slice, set, ways[k], 1);
  end

  if (walk) begin
    mc_maint_range(lines[0], lines[lines.size()-1] + 63);
    mc_maint(MC_INVAL, MC_RANGE, 0, 100_000);
    held[TD_PART] = 0;
  end else begin
    other.push_back(td_next_line(slice, set));
    td_read(TD_HOST_P0, other);
    held[TD_PART] = lines.size() - lost;
  end
  mc_snapshot(counts);
  td_expect(counts, held, what);
endtask

task automatic test_maint_tag_drop();
  logic [15:0] masks[MC_PARTS];
  set_window(0, win_ctrl(1'b1, 0, 1'b0, TD_PART, 1'b0, 1'b0), 20'h010, 20'h011, 20'h110);
  set_window(1, win_ctrl(1'b1, 0, 1'b0, 0, 1'b0, 1'b0), 20'h020, 20'h021, 20'h110);
  commit_windows(10_000);
  foreach (masks[p]) masks[p] = (p == 0) ? 16'h0000 : 16'hFFFF;
  mc_set_masks(masks);

  td_round(3, 7, 1, 1'b1, "walk drop with one lost tag");
  td_round(5, 20, 2, 1'b1, "walk drop with two lost tags");
  td_round(0, 41, 1, 1'b0, "lookup from another partition with one lost tag");
  td_round(6, 12, 3, 1'b0, "lookup from another partition with three lost tags");

  foreach (masks[p]) masks[p] = 16'hFFFF;
  mc_set_masks(masks);
endtask

// ----------------------------------------------------------------------------
// Partition of the tag under aliasing windows, and a range across 4 GiB
// ----------------------------------------------------------------------------

// Single-line reads at the given host addresses, counted in one partition
task automatic md_read_part(addr_t hosts[$], int part, output longint hits, output longint misses);
  mc_count_t  earlier[MC_PARTS];
  mc_count_t  later  [MC_PARTS];
  hly_axi_txn txn;
  mc_snapshot(earlier);
  foreach (hosts[i]) begin
    while (host_queued(i % HOSTS) >= 4) @(posedge clk);
    txn = make_burst(1'b0, hosts[i], 8'd1, 3'd5, BURST_INCR, 6'(i % 8));
    host_push(i % HOSTS, txn);
  end
  hosts_wait_idle(100_000);
  mc_snapshot(later);
  hits   = later[part].hit - earlier[part].hit;
  misses = later[part].miss - earlier[part].miss;
endtask

// Host addresses of translated lines through a window's bases
function automatic void md_hosts(addr_t lines[$], addr_t host, addr_t xlate,
                                 output addr_t hosts[$]);
  hosts.delete();
  foreach (lines[i]) hosts.push_back(host + (lines[i] - xlate));
endfunction

function automatic int md_bytes_in_memory(addr_t lines[$]);
  int count = 0;
  mem_writes_drain();
  foreach (lines[i]) begin
    for (int k = 0; k < 64; k++) begin
      if (hly_mem_img_pkg::mem_is_written(lines[i] + addr_t'(k))) count++;
    end
  end
  return count;
endfunction

// Windows 0 and 1 alias translated MiB 0x110 in partitions 1 and 2. Lines
// allocated through window 0 hold partition 1, also when window 1 writes them.
task automatic md_part_alias();
  localparam addr_t HOST_P1 = 40'h00_0100_0000;
  localparam addr_t HOST_P2 = 40'h00_0110_0000;
  addr_t lines[$];
  addr_t hosts[$];
  hly_axi_txn txn;
  mc_count_t counts[MC_PARTS];
  logic [31:0] kept;
  longint hits;
  longint misses;
  set_window(0, win_ctrl(1'b1, 0, 1'b0, 1, 1'b0, 1'b0), 20'h010, 20'h010, 20'h110);
  set_window(1, win_ctrl(1'b1, 0, 1'b0, 2, 1'b0, 1'b0), 20'h011, 20'h011, 20'h110);
  commit_windows(10_000);
  mc_maint(MC_CLEAN_INV, MC_ALL, 0, 100_000);

  for (int i = 0; i < 32; i++) lines.push_back(MD_XLATE + addr_t'(pick(0, 63)) * 4096 + 64 * i);
  foreach (lines[i]) begin
    txn = make_burst(1'b1, HOST_P1 + lines[i][19:0], 8'd1, 3'd5, BURST_INCR, 6'(i % 8));
    host_push(i % HOSTS, txn);
  end
  hosts_wait_idle(100_000);
  for (int i = 0; i < 32; i += 2) begin
    txn = make_burst(1'b1, HOST_P2 + lines[i][19:0] + 32, 8'd0, 3'd5, BURST_INCR, 6'(i % 8));
    host_push(i % HOSTS, txn);
  end
  hosts_wait_idle(100_000);
  mc_snapshot(counts);
  $display("part_alias: occupancy of partitions 1 and 2: %0d, %0d", counts[1].occ, counts[2].occ);
  if (counts[1].occ != 32 || counts[2].occ != 0) begin
    tb_fail($sformatf(
            "part_alias: occupancy %0d and %0d, expected 32 and 0", counts[1].occ, counts[2].occ));
  end

  // Operations on partition 2 find none of the lines
  mc_maint(MC_CLEAN, MC_PART, 2, 100_000);
  mc_maint(MC_INVAL, MC_PART, 2, 100_000);
  reg_read(16'h718, kept);
  if (kept != 0) tb_fail($sformatf("part_alias: invalidate of partition 2 kept %0d", kept));
  mc_maint(MC_CLEAN_INV, MC_PART, 2, 100_000);
  if (md_bytes_in_memory(lines) != 0) tb_fail("part_alias: partition 2 wrote back lines of 1");
  md_hosts(lines, HOST_P2, MD_XLATE, hosts);
  md_read_part(hosts, 2, hits, misses);
  if (misses != 0) tb_fail($sformatf("part_alias: %0d lines of partition 1 dropped", misses));

  // Partition 1 holds them all
  mc_maint(MC_INVAL, MC_PART, 1, 100_000);
  reg_read(16'h718, kept);
  if (kept != 32) tb_fail($sformatf("part_alias: invalidate of partition 1 kept %0d of 32", kept));
  mc_maint(MC_CLEAN_INV, MC_PART, 1, 100_000);
  md_lines_in_memory(lines, "part_alias, partition 1 cleaned");
  md_hosts(lines, HOST_P1, MD_XLATE, hosts);
  md_read_part(hosts, 1, hits, misses);
  if (hits != 0) tb_fail($sformatf("part_alias: %0d lines left in partition 1", hits));
endtask

// Window 2 maps host MiB 0x020 and 0x021 to the MiB on either side of 4 GiB.
// A range clean-invalidate from 4 KiB below to 4 KiB above the boundary.
task automatic md_high_range();
  localparam addr_t HOST = 40'h00_0200_0000;
  localparam addr_t XLATE = 40'h00_FFF0_0000;
  localparam addr_t BOUNDARY = 40'h01_0000_0000;
  addr_t in_range[$];
  addr_t out_range[$];
  addr_t hosts[$];
  hly_axi_txn txn;
  longint hits;
  longint misses;
  set_window(2, win_ctrl(1'b1, 0, 1'b0, 3, 1'b0, 1'b0), 20'h020, 20'h021, 20'h00FFF);
  commit_windows(10_000);
  for (int i = 0; i < 16; i++) begin
    in_range.push_back(BOUNDARY - 'h1000 + 64 * (4 * i + 3));
    in_range.push_back(BOUNDARY + 64 * (4 * i + 3));
    out_range.push_back(BOUNDARY - 'h2000 + 64 * (4 * i + 1));
    out_range.push_back(BOUNDARY + 'h1000 + 64 * (4 * i + 2));
  end
  md_hosts(in_range, HOST, XLATE, hosts);
  foreach (out_range[i]) hosts.push_back(HOST + (out_range[i] - XLATE));
  foreach (hosts[i]) begin
    txn = make_burst(1'b1, hosts[i], 8'd1, 3'd5, BURST_INCR, 6'(i % 8));
    host_push(i % HOSTS, txn);
  end
  hosts_wait_idle(100_000);
  mc_maint_range(BOUNDARY - 'h1000, BOUNDARY + 'hFFF);
  mc_maint(MC_CLEAN_INV, MC_RANGE, 0, 100_000);
  md_lines_in_memory(in_range, "range across 4 GiB");
  if (md_bytes_in_memory(out_range) != 0) tb_fail("range across 4 GiB wrote back lines outside it");
  md_hosts(in_range, HOST, XLATE, hosts);
  md_read_part(hosts, 3, hits, misses);
  $display("range across 4 GiB: %0d lines inside read again, %0d hits", in_range.size(), hits);
  if (hits != 0) tb_fail($sformatf("range across 4 GiB left %0d lines", hits));
  md_hosts(out_range, HOST, XLATE, hosts);
  md_read_part(hosts, 3, hits, misses);
  if (misses != 0) tb_fail($sformatf("range across 4 GiB dropped %0d lines outside it", misses));
endtask

// ----------------------------------------------------------------------------
// Window made uncached by a commit while its lines are dirty
// ----------------------------------------------------------------------------

task automatic test_maint_commit_unc();
  localparam int LINES = 32;
  hly_axi_txn txn;
  logic [31:0] status;
  logic err;
  bit tried = 1'b0;
  bit refused = 1'b0;
  bit accepted = 1'b0;
  longint started;
  longint done;
  hly_axi_txn unc_writes[$];
  logic [31:0] cause;
  addr_t line;

  // The lines are written after a clean-invalidate of the window has passed
  md_window(1);
  mc_maint_range(MD_XLATE, MD_XLATE + 40'hF_FFFF);
  mc_maint(MC_CLEAN_INV, MC_RANGE, 0, 100_000);
  for (int i = 0; i < LINES; i++) md_write_line(i % HOSTS, MD_XLATE + addr_t'(i) * 64, i % 3 == 0);
  hosts_wait_idle(100_000);

  // Dirty lines of window 1 keep a user clean busy when the commit is written
  set_window(1, win_ctrl(1'b1, 0, 1'b0, 0, 1'b0, 1'b0), 20'h020, 20'h020, 20'h120);
  commit_windows(10_000);
  md_fill(40'h00_1200_0000, 'h1_0000);
  mc_maint_start(MC_CLEAN, MC_ALL, 0, started);

  // The commit, with uncached writes to every third line queued behind it on
  // host 0 and taken at the swap. Once the user clean is done, a START while
  // the commit's clean runs is refused.
  set_window(0, win_ctrl(1'b0, 0, 1'b0, 0, 1'b0, 1'b0), 20'h010, 20'h010, 20'h110);
  reg_write(16'h00C, 32'h1);
  fork
    for (int i = 0; i < LINES; i += 3) begin
      line = MD_XLATE + addr_t'(i) * 64;
      txn  = make_burst(1'b1, md_host(line), 8'd1, 3'd5, BURST_INCR, 6'd1);
      if (i % 2 == 0) txn.wstrb[0] = txn.wstrb[0] & STRB_W'($urandom);
      host_push(0, txn);
      unc_writes.push_back(txn);
    end
    begin
      mc_maint_done(100_000, done);
      reg_read(16'h008, status);
      if (!status[1]) tb_fail("commit finished before the user clean");
      while (status[1]) begin
        if (status[2] && !tried) begin
          tried = 1'b1;
          mc_apb_write(16'h700, mc_cmd(MC_CLEAN, MC_RANGE, 0), err);
          reg_read(16'h008, status);
          if (err === 1'b1) refused = 1'b1;
          else if (status[1]) tb_fail("START accepted while the commit's clean ran");
          else accepted = 1'b1;
        end
        if (cycle - done > 100_000) begin
          tb_fail("commit still pending 100,000 cycles after the user clean");
          break;
        end
        reg_read(16'h008, status);
      end
      hly_model_commit_done();
    end
  join
  $display("commit_unc: user clean done at %0d, START during the commit's clean %s", done,
           !tried ? "not tried" : refused ? "refused" : "accepted after the clean");
  if (!tried) tb_fail("the commit's clean was never seen running");
  if (accepted) mc_maint_done(100_000, done);
  foreach (unc_writes[i]) begin
    md_wait_done(unc_writes[i], 100_000);
    if (unc_writes[i].resp.size() == 0 || unc_writes[i].resp[0] != 2'b00) begin
      tb_fail($sformatf("uncached write %0d not answered OKAY", i));
    end
  end

  // Uncached reads of every line on host 0, after its writes, checked by the
  // model: the writes' bytes where written, the cached data elsewhere
  for (int i = 0; i < LINES; i++) begin
    txn = make_burst(1'b0, md_host(MD_XLATE + addr_t'(i) * 64), 8'd1, 3'd5, BURST_INCR, 6'd2);
    host_push(0, txn);
  end
  hosts_wait_idle(100_000);

  // The commit's clean belongs to no user operation
  reg_read(16'h020, cause);
  if (cause[17]) tb_fail("MAINT_DONE set by the commit's clean-invalidate");
  $display("commit_unc: %0d uncached writes after the commit, %0d lines read", unc_writes.size(),
           LINES);
endtask

// ----------------------------------------------------------------------------
// Whole-cache clean of a fully dirty cache
// ----------------------------------------------------------------------------

task automatic test_maint_full_clean();
  localparam longint LIMIT = 50_000;
  mc_count_t counts[MC_PARTS];
  longint lines;
  longint started;
  longint done;
  addr_t bytes;

  // A contiguous, aligned cache-sized block puts one line of each tag in every
  // set of every slice
  lines = longint'(SETS) * longint'(SLICES) * 16;
  bytes = addr_t'(lines) * 64;
  md_window(int'((bytes + 40'hF_FFFF) >> 20));
  mem_write_checks_on();
  md_fill(MD_XLATE, bytes);
  mc_snapshot(counts);
  $display("full_clean: %0d lines written, partition 0 holds %0d", lines, counts[0].occ);
  if (counts[0].occ != lines) tb_fail($sformatf("%0d of %0d lines dirty", counts[0].occ, lines));

  mc_maint_start(MC_CLEAN, MC_ALL, 0, started);
  mc_maint_wait(10 * LIMIT, done);
  $display("maint_full_clean_cycles=%0d", done - started);
  if (done - started > LIMIT) begin
    tb_fail($sformatf("whole-cache clean took %0d cycles, limit %0d", done - started, LIMIT));
  end
  if (mc_image_check(
          0, 64'sh7FFF_FFFF_FFFF_FFFF, MD_XLATE, MD_XLATE + bytes - 1, "full_clean"
      ) != int'(lines)) begin
    tb_fail("not every written line was compared");
  end
endtask

// ----------------------------------------------------------------------------
// Reset in the middle of a walk, and a command in the first cycle after it
// ----------------------------------------------------------------------------

task automatic test_maint_reset();
  logic [31:0] status;
  logic [31:0] cause;
  logic err;
  bit written;
  longint started;
  longint start;

  md_window(1);
  mem_write_checks_on();
  md_fill(MD_XLATE, 'h2_0000);
  mc_maint_start(MC_CLEAN_INV, MC_ALL, 0, started);
  wait_cycles(60);
  reg_read(16'h714, status);
  if (!status[0]) tb_fail("walk finished before the reset");

  // Reset; the APB BFM leaves reset one edge early to write START in the
  // first cycle after it
  rst_n <= 1'b0;
  @(posedge clk);
  g_host[0].u_host.flush();
  g_host[1].u_host.flush();
  g_host[2].u_host.flush();
  g_host[3].u_host.flush();
  hly_model_forget();
  wait_cycles(5);
  @(negedge clk);
  force u_apb.i_rst_n = 1'b1;
  written = 1'b0;
  fork
    begin
      u_apb.write(16'h700, mc_cmd(MC_CLEAN, MC_ALL, 0), err);
      written = 1'b1;
    end
  join_none
  @(posedge clk);
  rst_n <= 1'b1;
  start = cycle;
  @(posedge clk);
  release u_apb.i_rst_n;
  while (!written) @(posedge clk);
  if (err !== 1'b0) tb_fail("MAINT_CMD in the first cycle after reset refused");
  if (cycle - start > 4 + APB_WAITS) tb_fail($sformatf("first APB write took %0d cycles", cycle - start));

  // The command completes
  do begin
    reg_read(16'h714, status);
    reg_read(16'h020, cause);
    if (cycle - start > 100_000) begin
      tb_fail("command written after reset never completed");
      break;
    end
  end while (status[0] || !cause[17]);
  $display("maint_reset: command after reset done by cycle %0d, %0d cycles after reset", cycle,
           cycle - start);
  reg_read(16'h008, status);
  if (!status[0]) tb_fail("STATUS.INIT_DONE clear after the command");

  // The block works on: write, clean and compare
  md_window(1);
  md_fill(MD_XLATE + 'h1_0000, 'h8000);
  mc_maint(MC_CLEAN, MC_ALL, 0, 100_000);
  if (mc_image_check(
          0, 64'sh7FFF_FFFF_FFFF_FFFF, MD_XLATE, MD_XLATE + 'hF_FFFF, "maint_reset"
      ) == 0) begin
    tb_fail("maint_reset: no line written after reset to compare");
  end
endtask

initial begin
  if (test_selected("maint_ring_set")) begin
    wait_ready();
    mem_write_checks_on();
    test_maint_ring_set();
    mc_clean_all_check("maint_ring_set");
    finish_test();
  end
  if (test_selected("maint_commit_unc")) begin
    wait_ready();
    mem_write_checks_on();
    test_maint_commit_unc();
    mc_clean_all_check("maint_commit_unc");
    finish_test();
  end
  if (test_selected("maint_full_clean")) begin
    wait_ready();
    test_maint_full_clean();
    finish_test();
  end
  if (test_selected("maint_ecc")) begin
    wait_ready();
    test_maint_ecc();
    mc_clean_all_check("maint_ecc");
    finish_test();
  end
  if (test_selected("maint_tag_drop")) begin
    wait_ready();
    test_maint_tag_drop();
    finish_test();
  end
  if (test_selected("maint_scopes")) begin
    wait_ready();
    mem_write_checks_on();
    md_part_alias();
    md_high_range();
    mc_clean_all_check("maint_scopes");
    finish_test();
  end
  if (test_selected("maint_reset")) begin
    wait_ready();
    test_maint_reset();
    finish_test();
  end
end
