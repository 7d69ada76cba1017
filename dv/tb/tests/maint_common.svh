// ============================================================================
// maint_common.svh : partition counters, maintenance and image checks
// ============================================================================

// ----------------------------------------------------------------------------
// Partition masks and event counters
// ----------------------------------------------------------------------------

localparam int MC_PARTS = 8;

typedef struct {
  longint occ;
  longint hit;
  longint miss;
} mc_count_t;

logic [15:0] mc_mask[MC_PARTS];

// Lines each partition's windows can reach, or -1 when the test does not say
longint mc_reach[MC_PARTS];

task automatic mc_set_masks(logic [15:0] masks[MC_PARTS]);
  logic [31:0] value;
  for (int p = 0; p < MC_PARTS; p++) begin
    reg_write(16'h040 + 16'(4 * p), 32'(masks[p]));
    reg_read(16'h040 + 16'(4 * p), value);
    if (value !== 32'(masks[p])) begin
      tb_fail($sformatf("PART_MASK[%0d] reads 0x%08h after writing 0x%04h", p, value, masks[p]));
    end
    mc_mask[p]  = masks[p];
    mc_reach[p] = -1;
  end
  $display("partition masks: %p", masks);
endtask

task automatic mc_snapshot(output mc_count_t counts[MC_PARTS]);
  logic [31:0] low;
  logic [31:0] high;
  reg_write(16'h800, 32'h1);
  for (int p = 0; p < MC_PARTS; p++) begin
    reg_read(16'h900 + 16'(32 * p), low);
    reg_read(16'h904 + 16'(32 * p), high);
    counts[p].occ = longint'({high, low});
    reg_read(16'h908 + 16'(32 * p), low);
    reg_read(16'h90C + 16'(32 * p), high);
    counts[p].hit = longint'({high, low});
    reg_read(16'h910 + 16'(32 * p), low);
    reg_read(16'h914 + 16'(32 * p), high);
    counts[p].miss = longint'({high, low});
  end
endtask

// No partition holds more lines than its ways give it, or than its windows
// can reach, and a partition with an empty mask holds none
function automatic void mc_check_occupancy(mc_count_t counts[MC_PARTS], string what);
  longint limit;
  for (int p = 0; p < MC_PARTS; p++) begin
    limit = longint'($countones(mc_mask[p])) * longint'(SETS) * longint'(SLICES);
    if (mc_reach[p] >= 0 && mc_reach[p] < limit) limit = mc_reach[p];
    if (counts[p].occ > limit) begin
      tb_fail($sformatf(
              "%s: partition %0d holds %0d lines, limit %0d (mask 0x%04h)",
              what,
              p,
              counts[p].occ,
              limit,
              mc_mask[p]
              ));
    end
  end
endfunction

task automatic mc_occupancy(string what);
  mc_count_t counts[MC_PARTS];
  mc_snapshot(counts);
  mc_check_occupancy(counts, what);
  $display("%s: occupancy %0d %0d %0d %0d %0d %0d %0d %0d", what, counts[0].occ, counts[1].occ,
           counts[2].occ, counts[3].occ, counts[4].occ, counts[5].occ, counts[6].occ,
           counts[7].occ);
endtask

// Hit rate of one partition in percent, from two snapshots
function automatic real mc_hit_pct(mc_count_t earlier[MC_PARTS], mc_count_t later[MC_PARTS], int p);
  longint hits;
  longint misses;
  hits   = later[p].hit - earlier[p].hit;
  misses = later[p].miss - earlier[p].miss;
  if (hits + misses == 0) return 0.0;
  return 100.0 * real'(hits) / real'(hits + misses);
endfunction

// ----------------------------------------------------------------------------
// Maintenance
// ----------------------------------------------------------------------------

localparam int MC_CLEAN = 1;
localparam int MC_INVAL = 2;
localparam int MC_CLEAN_INV = 3;
localparam int MC_RANGE = 0;
localparam int MC_PART = 1;
localparam int MC_ALL = 2;
localparam logic [31:0] MC_MAINT_DONE = 32'h0002_0000;

function automatic string mc_op_name(int op, int scope);
  string ops[4] = '{"no-op", "clean", "invalidate", "clean-invalidate"};
  string scopes[5] = '{"range", "partition", "all", "scope 3", "wrapping range"};
  return {ops[op%4], " ", scopes[scope%5]};
endfunction

function automatic logic [31:0] mc_cmd(int op, int scope, int part);
  return 32'h8000_0000 | (32'(part) << 4) | (32'(scope) << 2) | 32'(op);
endfunction

task automatic mc_apb_write(logic [15:0] addr, logic [31:0] data, output logic err);
  u_apb.write(addr, data, err);
endtask

// Range registers take translated byte addresses of the first and last line
task automatic mc_maint_range(addr_t first, addr_t last);
  reg_write(16'h704, {first[31:6], 6'd0});
  reg_write(16'h708, 32'(first[39:32]));
  reg_write(16'h70C, {last[31:6], 6'd0});
  reg_write(16'h710, 32'(last[39:32]));
endtask

// Write START and return the cycle the write completed
task automatic mc_maint_start(int op, int scope, int part, output longint started);
  logic err;
  logic [31:0] value;
  reg_write(16'h024, MC_MAINT_DONE);
  reg_write(16'h020, MC_MAINT_DONE);
  mc_apb_write(16'h700, mc_cmd(op, scope, part), err);
  started = cycle;
  if (err !== 1'b0) tb_fail($sformatf("MAINT_CMD %s refused", mc_op_name(op, scope)));
  reg_read(16'h714, value);
  if (op != 0 && scope != 3 && value[0] !== 1'b1) begin
    tb_fail($sformatf("MAINT_STATUS 0x%08h right after START of %s", value, mc_op_name(op, scope)));
  end
  $display("maintenance %s (partition %0d) started at cycle %0d, MAINT_STATUS 0x%0h", mc_op_name(
           op, scope), part, started, value);
endtask

// Wait for the interrupt of MAINT_DONE and clear it
task automatic mc_maint_done(longint limit, output longint done);
  logic [31:0] value;
  longint start;
  start = cycle;
  while (irq !== 1'b1) begin
    if (cycle - start > limit) begin
      tb_fail($sformatf("MAINT_DONE not raised %0d cycles after START", limit));
      done = cycle;
      return;
    end
    @(posedge clk);
  end

  // o_irq is one register behind the cause
  done = cycle - 1;
  reg_read(16'h020, value);
  if (!value[17]) tb_fail($sformatf("o_irq high with INT_CAUSE 0x%08h", value));
  reg_write(16'h020, MC_MAINT_DONE);
endtask

// Wait for MAINT_DONE, then check that the engine is idle
task automatic mc_maint_wait(longint limit, output longint done);
  logic [31:0] value;
  longint start;
  start = cycle;
  mc_maint_done(limit, done);
  reg_read(16'h714, value);
  if (value[0] !== 1'b0) tb_fail("MAINT_STATUS.BUSY still set after MAINT_DONE");
  reg_read(16'h008, value);
  if (value[2] !== 1'b0) tb_fail("STATUS.MAINT_BUSY still set after MAINT_DONE");
  $display("maintenance done at cycle %0d, %0d cycles after START", done, done - start);
endtask

task automatic mc_maint(int op, int scope, int part, longint limit);
  longint started;
  longint done;
  mc_maint_start(op, scope, part, started);
  mc_maint_wait(limit, done);
endtask

// ----------------------------------------------------------------------------
// Errors in the slices' arrays
// ----------------------------------------------------------------------------

// Flip a data bit of one way through the slice's test hook
task automatic mc_flip(int slice, int set, int way, int bit_index);
  slice_flip(HOOK_DATA, slice, set, way, bit_index);
endtask

// ----------------------------------------------------------------------------
// Memory image against the model
// ----------------------------------------------------------------------------

// Lines with translated addresses in [first, last] that a write touched and
// whose first write started before `earlier`: memory must hold a value that
// a read taken at the hold (or now, hold 0) may return. Returns the lines
// checked.
function automatic int mc_image_check(longint hold, longint earlier, addr_t first, addr_t last,
                                      string what);
  int count;
  int checked = 0;
  int failed = 0;
  longint la;
  int result;
  mem_writes_drain();
  count = hly_model_written_count();
  for (int index = 0; index < count; index++) begin
    la = hly_model_written_line(index);
    if (la < longint'(first >> 6) || la > longint'(last >> 6)) continue;
    if (hly_model_written_first(index) >= earlier) continue;
    result =
        hly_model_line_check(la, hly_mem_img_pkg::mem_read_line(addr_t'(la) << 6), hold, cycle);
    if (result < 0) continue;
    checked++;
    if (result != 0) begin
      failed++;
      if (failed <= 8) tb_fail({what, ": ", hly_model_msg()});
    end
  end
  if (failed > 8) tb_fail($sformatf("%s: %0d lines differ in all", what, failed));
  $display("%s: %0d written lines compared with memory, %0d differ", what, checked, failed);
  return checked;
endfunction

// Whole-cache clean with no traffic, then every written line against memory
task automatic mc_clean_all_check(string what);
  hosts_wait_idle(500_000);
  mc_maint(MC_CLEAN, MC_ALL, 0, 200_000);
  if (mc_image_check(0, 64'sh7FFF_FFFF_FFFF_FFFF, '0, '1, what) == 0) begin
    tb_fail({what, ": no written line to compare"});
  end
  $display("%s: %0d memory write beats checked against the write history", what, mem_beats_checked);
  if (mem_beats_checked == 0) tb_fail({what, ": no memory write seen"});
endtask
