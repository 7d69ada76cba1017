// ============================================================================
// regs.svh : register map, access types and reset values
// ============================================================================

// Masks of the defined bits of each register kind
localparam logic [31:0] REGS_WIN_CTRL_MASK = 32'h0000_1FFF;
localparam logic [31:0] REGS_MB_MASK = 32'h000F_FFFF;
localparam logic [31:0] REGS_INT_MASK = 32'h007F_0FFF;

// Cause bits checked for value. REC_WMARK and REC_WMARK1 are left out,
// because a record ring at its reset watermark of 0 may count as at or above it.
localparam logic [31:0] REGS_CAUSE_MASK = 32'h0067_0FFF;
localparam logic [31:0] REGS_PTR_MASK = 32'h80FF_FFFF;
localparam logic [31:0] REGS_BW_MASK = 32'h03FF_3FFF;

typedef enum {
  REGS_RW,
  REGS_RO,
  REGS_WO,
  REGS_W1C,
  REGS_SPECIAL
} regs_kind_e;

typedef struct {
  logic [15:0] addr;
  string       name;
  regs_kind_e  kind;
  logic [31:0] reset;
  logic [31:0] mask;
} regs_entry_t;

int regs_errors = 0;
regs_entry_t regs_map[$];

function automatic void regs_fail(string what);
  regs_errors++;
  tb_fail({"regs: ", what});
endfunction

function automatic void regs_add(logic [15:0] addr, string name, regs_kind_e kind,
                                 logic [31:0] reset, logic [31:0] mask);
  regs_map.push_back('{addr, name, kind, reset, mask});
endfunction

// Every transfer must complete after its one wait state
task automatic regs_write(logic [15:0] addr, logic [31:0] data, output logic err);
  u_apb.write(addr, data, err);
  if (u_apb.last_waits != APB_WAITS)
    regs_fail($sformatf("write 0x%04h took %0d wait states", addr, u_apb.last_waits));
endtask

task automatic regs_read(logic [15:0] addr, output logic [31:0] data, output logic err);
  u_apb.read(addr, data, err);
  if (u_apb.last_waits != APB_WAITS)
    regs_fail($sformatf("read 0x%04h took %0d wait states", addr, u_apb.last_waits));
endtask

task automatic regs_expect(logic [15:0] addr, logic [31:0] mask, logic [31:0] expected,
                           string what);
  logic [31:0] data;
  logic err;
  regs_read(addr, data, err);
  if (err !== 1'b0) regs_fail($sformatf("%s: read 0x%04h answered PSLVERR", what, addr));
  if ((data & mask) !== (expected & mask)) begin
    regs_fail($sformatf(
              "%s: 0x%04h reads 0x%08h, expected 0x%08h under mask 0x%08h",
              what,
              addr,
              data,
              expected,
              mask
              ));
  end
endtask

task automatic regs_expect_write(logic [15:0] addr, logic [31:0] data, logic expect_err,
                                 string what);
  logic err;
  regs_write(addr, data, err);
  if (err !== expect_err) begin
    regs_fail($sformatf(
              "%s: write 0x%08h to 0x%04h answered PSLVERR=%b, expected %b",
              what,
              data,
              addr,
              err,
              expect_err
              ));
  end
endtask

task automatic regs_wait_status(int bit_index, logic value, int limit, string what);
  logic [31:0] data;
  logic err;
  for (int tries = 0; tries < limit; tries++) begin
    regs_read(16'h0008, data, err);
    if (data[bit_index] === value) return;
  end
  regs_fail($sformatf("%s: STATUS bit %0d not %b after %0d reads", what, bit_index, value, limit));
endtask

// ============================================================================
// Map from the register tables
// ============================================================================

function automatic void regs_build_map();
  logic [15:0] base;
  logic [31:0] config_value;
  config_value = {16'd0, 8'd16, 4'($clog2(SETS)), 4'($clog2(SLICES))};

  // Global registers
  regs_add(16'h000, "ID", REGS_RO, 32'h484C_5901, 32'hFFFF_FFFF);
  regs_add(16'h004, "CONFIG", REGS_RO, config_value, 32'h0000_FFFF);
  regs_add(16'h00C, "COMMIT", REGS_WO, 32'h0, 32'h0000_0001);
  regs_add(16'h010, "AGE_LIMIT", REGS_RW, 32'd64, 32'h0000_00FF);
  regs_add(16'h014, "COALESCE_WAIT", REGS_RW, 32'd8, 32'h0000_00FF);
  regs_add(16'h018, "SCRUB_INTERVAL", REGS_RW, 32'd0, 32'h00FF_FFFF);
  regs_add(16'h020, "INT_CAUSE", REGS_W1C, 32'd0, REGS_CAUSE_MASK);
  regs_add(16'h024, "INT_ENABLE", REGS_RW, 32'd0, REGS_INT_MASK);
  regs_add(16'h030, "ERRLOG_INFO", REGS_RO, 32'd0, 32'h8000_0F1F);
  regs_add(16'h034, "ERRLOG_ADDR_LO", REGS_RO, 32'd0, 32'hFFFF_FFFF);
  regs_add(16'h038, "ERRLOG_ADDR_HI", REGS_RO, 32'd0, 32'h0000_00FF);
  regs_add(16'h03C, "ERRLOG_COUNT", REGS_SPECIAL, 32'd0, 32'hFFFF_FFFF);
  for (int p = 0; p < 8; p++) begin
    regs_add(16'h040 + 16'(4 * p), $sformatf("PART_MASK[%0d]", p), REGS_RW, 32'h0000_FFFF,
             32'h0000_FFFF);
  end
  for (int p = 0; p < 8; p++) begin
    regs_add(16'h0C0 + 16'(4 * p), $sformatf("BW_CTRL[%0d]", p), REGS_SPECIAL, 32'h0, REGS_BW_MASK);
  end

  // Windows, shadow and active
  for (int w = 0; w < 16; w++) begin
    base = 16'h100 + 16'(16 * w);
    regs_add(base + 16'h0, $sformatf("WIN_CTRL[%0d]", w), REGS_RW, 0, REGS_WIN_CTRL_MASK);
    regs_add(base + 16'h4, $sformatf("WIN_BASE[%0d]", w), REGS_RW, 0, REGS_MB_MASK);
    regs_add(base + 16'h8, $sformatf("WIN_LIMIT[%0d]", w), REGS_RW, 0, REGS_MB_MASK);
    regs_add(base + 16'hC, $sformatf("WIN_REMAP[%0d]", w), REGS_RW, 0, REGS_MB_MASK);
    base = 16'h200 + 16'(16 * w);
    regs_add(base + 16'h0, $sformatf("active WIN_CTRL[%0d]", w), REGS_RO, 0, REGS_WIN_CTRL_MASK);
    regs_add(base + 16'h4, $sformatf("active WIN_BASE[%0d]", w), REGS_RO, 0, REGS_MB_MASK);
    regs_add(base + 16'h8, $sformatf("active WIN_LIMIT[%0d]", w), REGS_RO, 0, REGS_MB_MASK);
    regs_add(base + 16'hC, $sformatf("active WIN_REMAP[%0d]", w), REGS_RO, 0, REGS_MB_MASK);
  end

  // Rings (the ring size is left above 0 to stay within its stated range)
  for (int r = 0; r < 8; r++) begin
    base = 16'h400 + 16'(32 * r);
    regs_add(base + 16'h00, $sformatf("RING_CTRL[%0d]", r), REGS_RW, 0, 32'h0000_FF0E);
    regs_add(base + 16'h04, $sformatf("RING_BASE[%0d]", r), REGS_RW, 0, REGS_MB_MASK);
    regs_add(base + 16'h08, $sformatf("RING_SIZE[%0d]", r), REGS_RW, 1, 32'h0000_00FF);
    regs_add(base + 16'h0C, $sformatf("RING_PROD[%0d]", r), REGS_RO, 0, REGS_PTR_MASK);
    regs_add(base + 16'h10, $sformatf("RING_CONS[%0d]", r), REGS_SPECIAL, 0, REGS_PTR_MASK);
    regs_add(base + 16'h14, $sformatf("RING_WMARK[%0d]", r), REGS_RW, 0, 32'h00FF_FFFF);
    regs_add(base + 16'h18, $sformatf("RING_LOSS_LO[%0d]", r), REGS_RO, 0, 32'hFFFF_FFFF);
    regs_add(base + 16'h1C, $sformatf("RING_LOSS_HI[%0d]", r), REGS_RO, 0, 32'hFFFF_FFFF);
  end

  // Capture blocks. CAP_POST is left out of the pattern writes, which lie
  // above its limit.
  for (int r = 0; r < 8; r++) begin
    base = 16'h300 + 16'(32 * r);
    regs_add(base + 16'h00, $sformatf("CAP_CTRL[%0d]", r), REGS_RW, 1, 32'h0000_0007);
    regs_add(base + 16'h04, $sformatf("CAP_POST[%0d]", r), REGS_SPECIAL, 0, 32'h00FF_FFFF);
    regs_add(base + 16'h08, $sformatf("CAP_TRIGGER[%0d]", r), REGS_WO, 0, 32'hFFFF_FFFF);
    regs_add(base + 16'h0C, $sformatf("CAP_FREE[%0d]", r), REGS_WO, 0, 32'hFFFF_FFFF);
    regs_add(base + 16'h10, $sformatf("CAP_STATUS[%0d]", r), REGS_RO, 0, 32'h3FFF_FFFF);
    regs_add(base + 16'h14, $sformatf("CAP_MISSED[%0d]", r), REGS_RO, 0, 32'hFFFF_FFFF);
  end

  // Record rings, one per stash port. Port 0's names carry no suffix.
  for (int p = 0; p < STASH_PORTS; p++) begin
    string suffix;
    suffix = (p == 0) ? "" : $sformatf("[%0d]", p);
    base   = 16'h500 + 16'(32 * p);
    regs_add(base + 16'h00, {"REC_CTRL", suffix}, REGS_RW, 0, 32'h0000_00E0);
    regs_add(base + 16'h04, {"REC_BASE", suffix}, REGS_RW, 0, REGS_MB_MASK);
    regs_add(base + 16'h08, {"REC_SIZE", suffix}, REGS_RW, 1, 32'h0000_00FF);
    regs_add(base + 16'h0C, {"REC_PROD", suffix}, REGS_RO, 0, REGS_PTR_MASK);
    regs_add(base + 16'h10, {"REC_CONS", suffix}, REGS_SPECIAL, 0, REGS_PTR_MASK);
    regs_add(base + 16'h14, {"REC_WMARK", suffix}, REGS_RW, 0, 32'h00FF_FFFF);
  end

  // Channels, eight of each stash port
  for (int c = 0; c < CHANNELS; c++) begin
    base = 16'h600 + 16'(16 * c);
    regs_add(base + 16'h0, $sformatf("CH_CTRL[%0d]", c), REGS_SPECIAL, 0, 32'h0000_0003);
    regs_add(base + 16'h4, $sformatf("CH_START_SEQ[%0d]", c), REGS_RW, 0, 32'hFFFF_FFFF);
    regs_add(base + 16'h8, $sformatf("CH_EXPECT[%0d]", c), REGS_RO, 0, 32'hFFFF_FFFF);
  end

  // Maintenance. The address words are checked only in bits whose meaning
  // does not depend on where the address field sits in the word.
  regs_add(16'h700, "MAINT_CMD", REGS_SPECIAL, 0, 32'h8000_007F);
  regs_add(16'h704, "MAINT_START_LO", REGS_RW, 0, 32'h03FF_FFC0);
  regs_add(16'h708, "MAINT_START_HI", REGS_RW, 0, 32'h0000_00FF);
  regs_add(16'h70C, "MAINT_END_LO", REGS_RW, 0, 32'h03FF_FFC0);
  regs_add(16'h710, "MAINT_END_HI", REGS_RW, 0, 32'h0000_00FF);
  regs_add(16'h714, "MAINT_STATUS", REGS_RO, 0, 32'h0000_0001);
  regs_add(16'h718, "MAINT_KEPT", REGS_RO, 0, 32'hFFFF_FFFF);

  // Events
  regs_add(16'h800, "EVT_SNAPSHOT", REGS_WO, 0, 32'h0000_0000);
  for (int p = 0; p < 8; p++) begin
    for (int word = 0; word < 6; word++) begin
      regs_add(16'h900 + 16'(32 * p + 4 * word), $sformatf("PART counter %0d word %0d", p, word),
               REGS_RO, 0, 32'h0000_0000);
    end
  end
  for (int c = 0; c < CHANNELS; c++) begin
    for (int word = 0; word < 10; word++) begin
      regs_add((c < 8 ? 16'hA00 + 16'(64 * c) : 16'hE00 + 16'(64 * (c - 8))) + 16'(4 * word),
               $sformatf("CH_CLASS %0d word %0d", c, word), REGS_RO, 0, 32'h0000_0000);
    end
  end
  for (int p = 0; p < 8; p++) begin
    for (int port = 0; port < 2; port++) begin
      for (int word = 0; word < 4; word++) begin
        regs_add(16'hC00 + 16'(64 * p + 32 * port + 4 * word), $sformatf(
                 "MEM_%s_LINES[%0d][%0d] word %0d", word < 2 ? "RD" : "WR", p, port, word % 2),
                 REGS_RO, 0, 32'h0000_0000);
      end
    end
  end
endfunction

// ============================================================================
// Bandwidth settings
// ============================================================================

// A write that would leave a partition unable to read is refused whole
function automatic bit regs_bw_refused(logic [31:0] value);
  logic [1:0] mode;
  mode = value[1:0];
  if (mode == 2'd3) return 1'b1;
  if (mode == 2'd2 && value[13:2] == 12'd0) return 1'b1;
  return mode != 2'd0 && value[25:16] == 10'd0;
endfunction

task automatic regs_bw_checks();
  logic [31:0] values[$];
  logic [31:0] held;
  logic [15:0] addr;
  logic [31:0] data;
  logic err;

  values = '{
      32'h03FF_3FFE,
      32'h0001_0006,
      32'h0040_0A69,
      32'h0000_0000,
      32'h03FF_3FFF,
      32'h0010_0002,
      32'h0000_1001,
      32'h0000_1002,
      32'h0000_0000,
      32'h0000_3FFC,
      32'hFC00_C000,
      32'h0200_2001,
      32'h5A3C_A5C3,
      32'hA5C3_5A3C
  };
  for (int p = 0; p < 8; p++) begin
    addr = 16'h0C0 + 16'(4 * p);
    held = 32'h0;
    foreach (values[k]) begin
      regs_expect_write(addr, values[k], regs_bw_refused(values[k] & REGS_BW_MASK), $sformatf(
                        "BW_CTRL[%0d] value %0d", p, k));
      if (!regs_bw_refused(values[k] & REGS_BW_MASK)) held = values[k] & REGS_BW_MASK;
      regs_expect(addr, 32'hFFFF_FFFF, held, $sformatf("BW_CTRL[%0d] after value %0d", p, k));
    end

    // A strobed write is checked on the merged word
    regs_expect_write(addr, 32'h0020_0412, 1'b0, $sformatf("BW_CTRL[%0d] hard", p));
    u_apb.write_strb(addr, 32'h0000_0000, 4'b0100, err);
    if (err !== 1'b1) regs_fail($sformatf("BW_CTRL[%0d] strobed BURST 0 answered OKAY", p));
    u_apb.write_strb(addr, 32'h0000_0003, 4'b0001, err);
    if (err !== 1'b1) regs_fail($sformatf("BW_CTRL[%0d] strobed MODE 3 answered OKAY", p));
    u_apb.write_strb(addr, 32'h0000_00FD, 4'b0001, err);
    if (err !== 1'b0) regs_fail($sformatf("BW_CTRL[%0d] strobed soft answered PSLVERR", p));
    regs_expect(addr, 32'hFFFF_FFFF, 32'h0020_04FD, $sformatf("BW_CTRL[%0d] strobed", p));
    regs_expect_write(addr, 32'h0, 1'b0, $sformatf("BW_CTRL[%0d] restore", p));
  end

  // Partitions are independent
  regs_expect_write(16'h0C8, 32'h0008_0029, 1'b0, "BW_CTRL[2] soft");
  for (int p = 0; p < 8; p++) begin
    regs_expect(16'h0C0 + 16'(4 * p), 32'hFFFF_FFFF, p == 2 ? 32'h0008_0029 : 32'h0, $sformatf(
                "BW_CTRL[%0d] beside BW_CTRL[2]", p));
  end
  regs_expect_write(16'h0C8, 32'h0, 1'b0, "BW_CTRL[2] restore");
  regs_read(16'h0E0, data, err);
  if (err !== 1'b1) regs_fail("read of 0x0E0 past BW_CTRL[7] answered OKAY");
endtask

// ============================================================================
// Test
// ============================================================================

task automatic test_regs();
  logic [31:0] data;
  logic [31:0] pattern;
  logic err;
  logic [15:0] unmapped[$];
  logic [15:0] base;

  regs_build_map();
  regs_wait_status(0, 1'b1, 4 * SETS, "INIT_DONE");
  regs_expect(16'h008, 32'h0000_0007, 32'h0000_0001, "STATUS after init");

  // Reset values, and refused writes to read-only registers
  foreach (regs_map[i]) begin
    regs_expect(regs_map[i].addr, regs_map[i].mask,
                regs_map[i].kind == REGS_WO ? 0 : regs_map[i].reset, {regs_map[i].name, " reset"});
  end
  foreach (regs_map[i]) begin
    if (regs_map[i].kind != REGS_RO) continue;
    regs_expect_write(regs_map[i].addr, ~regs_map[i].reset, 1'b1, {regs_map[i].name, " is RO"});
    regs_expect(regs_map[i].addr, regs_map[i].mask, regs_map[i].reset, {
                regs_map[i].name, " after refused write"});
  end
  regs_expect_write(16'h008, 32'hFFFF_FFFF, 1'b1, "STATUS is RO");

  // Read-write registers: two patterns, read back under the field mask
  foreach (regs_map[i]) begin
    if (regs_map[i].kind != REGS_RW || regs_map[i].mask == 0) continue;
    for (int round = 0; round < 2; round++) begin
      pattern = (round == 0) ? 32'hA5C3_5A3C : 32'h5A3C_A5C3;
      if (regs_map[i].name.substr(0, 7) == "WIN_CTRL") pattern[3:2] = 2'(round);
      // Rings and the record rings stay disabled here
      if (regs_map[i].name.substr(0, 8) == "RING_CTRL" || regs_map[i].name.substr(0, 7) == "REC_CTRL") begin
        pattern[0] = 1'b0;
      end
      if (regs_map[i].name.substr(0, 8) == "RING_SIZE" || regs_map[i].name.substr(0, 7) == "REC_SIZE") begin
        pattern[7:0] = 8'(3 + 100 * round);
      end
      regs_expect_write(regs_map[i].addr, pattern, 1'b0, {regs_map[i].name, " write"});
      regs_expect(regs_map[i].addr, regs_map[i].mask, pattern, {regs_map[i].name, " readback"});
    end
    regs_expect_write(regs_map[i].addr, regs_map[i].reset, 1'b0, {regs_map[i].name, " restore"});
  end

  // Byte strobes keep the bytes whose strobe is low
  u_apb.write_strb(16'h040, 32'h0000_1234, 4'b0001, err);
  regs_expect(16'h040, 32'h0000_FFFF, 32'h0000_FF34, "PART_MASK[0] strobe 0001");
  u_apb.write_strb(16'h040, 32'h0000_5678, 4'b0000, err);
  regs_expect(16'h040, 32'h0000_FFFF, 32'h0000_FF34, "PART_MASK[0] no strobe");
  regs_expect_write(16'h040, 32'h0000_FFFF, 1'b0, "PART_MASK[0] restore");

  // BW_CTRL takes a setting as a whole and refuses one that would stop reads
  regs_expect_write(16'h0C8, 32'h0040_0106, 1'b0, "BW_CTRL[2] hard");
  regs_expect(16'h0C8, 32'h03FF_3FFF, 32'h0040_0106, "BW_CTRL[2] readback");
  regs_expect_write(16'h0C8, 32'h0040_0003, 1'b1, "BW_CTRL[2] MODE 3");
  regs_expect_write(16'h0C8, 32'h0040_0002, 1'b1, "BW_CTRL[2] hard with RATE 0");
  regs_expect_write(16'h0C8, 32'h0000_0105, 1'b1, "BW_CTRL[2] soft with BURST 0");
  regs_expect(16'h0C8, 32'h03FF_3FFF, 32'h0040_0106, "BW_CTRL[2] kept");
  regs_expect_write(16'h0C8, 32'h0000_0000, 1'b0, "BW_CTRL[2] restore");

  // Address bits 1:0 are ignored
  regs_expect_write(16'h013, 32'h0000_0021, 1'b0, "AGE_LIMIT through 0x013");
  regs_expect(16'h010, 32'h0000_00FF, 32'h0000_0021, "AGE_LIMIT written through 0x013");
  regs_expect(16'h012, 32'h0000_00FF, 32'h0000_0021, "AGE_LIMIT read through 0x012");
  regs_expect_write(16'h010, 32'd64, 1'b0, "AGE_LIMIT restore");

  // Unmapped addresses answer PSLVERR both ways and change nothing
  unmapped = '{
      16'h01C,
      16'h028,
      16'h02C,
      16'h060,
      16'h0FC,
      16'h318,
      16'h31C,
      16'h3FC,
      16'h518,
      16'h51C,
      16'h538,
      16'h53C,
      16'h5FC,
      16'h60C,
      16'h6FC,
      16'h71C,
      16'h7FC,
      16'h804,
      16'h8FC,
      16'h918,
      16'h9FC,
      16'hA28,
      16'hA3C,
      16'h0E0,
      16'hC10,
      16'hC1C,
      16'hC3C,
      16'hDDC,
      16'hDFC,
      16'hE28,
      16'hFFC,
      16'h1000,
      16'h8000,
      16'hFFFC
  };
  foreach (unmapped[i]) begin
    regs_read(unmapped[i], data, err);
    if (err !== 1'b1) regs_fail($sformatf("read of unmapped 0x%04h answered OKAY", unmapped[i]));
    regs_expect_write(unmapped[i], 32'hFFFF_FFFF, 1'b1, $sformatf("unmapped 0x%04h", unmapped[i]));
  end
  foreach (regs_map[i]) begin
    regs_expect(regs_map[i].addr, regs_map[i].mask,
                regs_map[i].kind == REGS_WO ? 0 : regs_map[i].reset, {
                regs_map[i].name, " after unmapped writes"});
  end

  // WIN_CTRL with MODE 3 is refused
  regs_expect_write(16'h100, 32'h0000_000D, 1'b1, "WIN_CTRL[0] MODE 3");
  regs_expect(16'h100, REGS_WIN_CTRL_MASK, 32'h0, "WIN_CTRL[0] after MODE 3");

  // Commit copies the shadow table, sets COMMIT_DONE and raises the interrupt
  regs_expect_write(16'h170, 32'h0000_1FF7, 1'b0, "shadow WIN_CTRL[7]");
  regs_expect_write(16'h174, 32'h0000_0123, 1'b0, "shadow WIN_BASE[7]");
  regs_expect_write(16'h178, 32'h0000_0456, 1'b0, "shadow WIN_LIMIT[7]");
  regs_expect_write(16'h17C, 32'h000F_0789, 1'b0, "shadow WIN_REMAP[7]");
  regs_expect(16'h270, REGS_WIN_CTRL_MASK, 32'h0, "active WIN_CTRL[7] before commit");
  regs_expect(16'h020, REGS_CAUSE_MASK, 32'h0, "INT_CAUSE before commit");
  regs_expect_write(16'h024, 32'h0001_0000, 1'b0, "INT_ENABLE COMMIT_DONE");
  regs_expect_write(16'h00C, 32'h0000_0001, 1'b0, "COMMIT");
  regs_wait_status(1, 1'b0, 64, "COMMIT_PENDING clear");
  regs_expect(16'h270, REGS_WIN_CTRL_MASK, 32'h0000_1FF7, "active WIN_CTRL[7]");
  regs_expect(16'h274, REGS_MB_MASK, 32'h0000_0123, "active WIN_BASE[7]");
  regs_expect(16'h278, REGS_MB_MASK, 32'h0000_0456, "active WIN_LIMIT[7]");
  regs_expect(16'h27C, REGS_MB_MASK, 32'h000F_0789, "active WIN_REMAP[7]");
  regs_expect(16'h020, REGS_CAUSE_MASK, 32'h0001_0000, "INT_CAUSE after commit");
  repeat (2) @(posedge clk);
  if (irq !== 1'b1) regs_fail("o_irq low with COMMIT_DONE set and enabled");
  regs_expect_write(16'h024, 32'h0000_0000, 1'b0, "INT_ENABLE off");
  repeat (2) @(posedge clk);
  if (irq !== 1'b0) regs_fail("o_irq high with every enable clear");
  regs_expect_write(16'h020, 32'hFFFE_FFFF, 1'b0, "INT_CAUSE write 1 to other bits");
  regs_expect(16'h020, REGS_CAUSE_MASK, 32'h0001_0000, "INT_CAUSE kept by writing 0");
  regs_expect_write(16'h020, 32'h0001_0000, 1'b0, "INT_CAUSE clear");
  regs_expect(16'h020, REGS_CAUSE_MASK, 32'h0, "INT_CAUSE after W1C");

  // A commit with no changed window also completes
  regs_expect_write(16'h00C, 32'h0000_0001, 1'b0, "COMMIT unchanged");
  regs_wait_status(1, 1'b0, 64, "COMMIT_PENDING clear, nothing changed");
  regs_expect(16'h020, REGS_CAUSE_MASK, 32'h0001_0000, "COMMIT_DONE with nothing changed");
  regs_expect_write(16'h020, 32'h0001_0000, 1'b0, "INT_CAUSE clear");

  // Restore window 7 to its reset state
  for (int word = 0; word < 4; word++) begin
    regs_expect_write(16'h170 + 16'(4 * word), 32'h0, 1'b0, "shadow window 7 restore");
  end
  regs_expect_write(16'h00C, 32'h0000_0001, 1'b0, "COMMIT restore");
  regs_wait_status(1, 1'b0, 64, "COMMIT_PENDING clear after restore");
  regs_expect(16'h270, REGS_WIN_CTRL_MASK, 32'h0, "active WIN_CTRL[7] restored");
  regs_expect_write(16'h020, 32'hFFFF_FFFF, 1'b0, "INT_CAUSE clear all");

  // A ring takes configuration only while disabled, except a write that only clears EN
  base = 16'h460;
  regs_expect_write(base + 16'h00, 32'h0000_A503, 1'b0, "RING_CTRL[3] enable");
  regs_expect(base + 16'h00, 32'h0001_FF0F, 32'h0000_A503, "RING_CTRL[3] enabled");
  regs_expect(base + 16'h0C, REGS_PTR_MASK, 32'h0, "RING_PROD[3] after enable");
  regs_expect(base + 16'h10, REGS_PTR_MASK, 32'h0, "RING_CONS[3] after enable");
  regs_expect(16'h020, 32'h0004_0000, 32'h0004_0000, "RING_WMARK with fill 0 at watermark 0");
  regs_expect_write(base + 16'h04, 32'h0000_0042, 1'b1, "RING_BASE[3] while enabled");
  regs_expect(base + 16'h04, REGS_MB_MASK, 32'h0, "RING_BASE[3] kept");
  regs_expect_write(base + 16'h08, 32'h0000_0004, 1'b1, "RING_SIZE[3] while enabled");
  regs_expect(base + 16'h08, 32'h0000_00FF, 32'h1, "RING_SIZE[3] kept");
  regs_expect_write(base + 16'h00, 32'h0000_A505, 1'b1, "RING_CTRL[3] policy while enabled");
  regs_expect_write(base + 16'h00, 32'h0000_0000, 1'b1, "RING_CTRL[3] clearing more than EN");
  regs_expect(base + 16'h00, 32'h0000_FF07, 32'h0000_A503, "RING_CTRL[3] kept");
  regs_expect_write(base + 16'h14, 32'h0000_0010, 1'b0, "RING_WMARK[3] while enabled");
  regs_expect(base + 16'h14, 32'h00FF_FFFF, 32'h10, "RING_WMARK[3] written while enabled");
  regs_expect_write(16'h020, 32'h0004_0000, 1'b0, "INT_CAUSE clear RING_WMARK");
  regs_expect(16'h020, 32'h0004_0000, 32'h0, "RING_WMARK with fill 0 under watermark 16");
  regs_expect_write(base + 16'h00, 32'h0000_A50B, 1'b1, "RING_CTRL[3] PORT while enabled");
  regs_expect_write(base + 16'h00, 32'h0000_A502, 1'b0, "RING_CTRL[3] clear EN only");
  regs_expect(base + 16'h00, 32'h0001_FF0F, 32'h0000_A502, "RING_CTRL[3] disabled");

  // PORT changes while the idle ring is disabled, and INFLIGHT takes no write
  regs_expect_write(base + 16'h00, 32'h0001_A50A, 1'b0, "RING_CTRL[3] PORT 1");
  regs_expect(base + 16'h00, 32'h0001_FF0F, 32'h0000_A50A, "RING_CTRL[3] owned by port 1");
  regs_expect_write(base + 16'h00, 32'h0000_A50B, 1'b0, "RING_CTRL[3] enable for port 1");
  regs_expect(base + 16'h00, 32'h0001_FF0F, 32'h0000_A50B, "RING_CTRL[3] enabled for port 1");
  regs_expect_write(base + 16'h00, 32'h0000_A50A, 1'b0, "RING_CTRL[3] port 1 clear EN only");
  regs_expect_write(base + 16'h00, 32'h0000_A502, 1'b0, "RING_CTRL[3] back to port 0");
  regs_expect(base + 16'h00, 32'h0001_FF0F, 32'h0000_A502, "RING_CTRL[3] owned by port 0");
  regs_expect_write(base + 16'h00, 32'h0, 1'b0, "RING_CTRL[3] restore");
  regs_expect_write(base + 16'h14, 32'h0, 1'b0, "RING_WMARK[3] restore");

  // A consumer pointer outside the ring order is refused and logged
  regs_expect_write(16'h03C, 32'h0, 1'b0, "ERRLOG_COUNT clear");
  regs_expect_write(base + 16'h10, 32'h0000_0005, 1'b1, "RING_CONS[3] beyond the producer");
  regs_expect(base + 16'h10, REGS_PTR_MASK, 32'h0, "RING_CONS[3] kept");
  regs_expect(16'h030, 32'h8000_0F1F, 32'h8000_050A, "ERRLOG_INFO after refused RING_CONS");
  regs_expect(16'h034, 32'hFFFF_FFFF, 32'(base + 16'h10), "ERRLOG_ADDR_LO of RING_CONS[3]");
  regs_expect(16'h038, 32'h0000_00FF, 32'h0, "ERRLOG_ADDR_HI of RING_CONS[3]");
  regs_expect(16'h03C, 32'h7FFF_FFFF, 32'h1, "ERRLOG_COUNT after refused RING_CONS");
  regs_expect(16'h020, 32'h0000_0400, 32'h0000_0400, "INT_CAUSE ERR_CONS_REFUSED");
  regs_expect_write(base + 16'h10, 32'h0000_0000, 1'b0, "RING_CONS[3] equal to both pointers");
  regs_expect_write(16'h510, 32'h0000_0007, 1'b1, "REC_CONS beyond the producer");
  regs_expect(16'h510, REGS_PTR_MASK, 32'h0, "REC_CONS kept");
  regs_expect(16'h03C, 32'hFFFF_FFFF, 32'h8000_0002, "ERRLOG_COUNT overflow after second error");
  regs_expect(16'h030, 32'h8000_0F1F, 32'h8000_050A, "ERRLOG_INFO keeps the first error");
  regs_expect(16'h034, 32'hFFFF_FFFF, 32'(base + 16'h10), "ERRLOG_ADDR_LO keeps the first error");
  regs_expect_write(16'h03C, 32'h1234_5678, 1'b0, "ERRLOG_COUNT write clears");
  regs_expect(16'h03C, 32'hFFFF_FFFF, 32'h0, "ERRLOG_COUNT after clear");
  regs_expect(16'h030, 32'h8000_0000, 32'h0, "ERRLOG_INFO after clear");
  regs_expect_write(16'h020, 32'hFFFF_FFFF, 1'b0, "INT_CAUSE clear all");
  regs_expect(16'h020, REGS_CAUSE_MASK, 32'h0, "INT_CAUSE after clear all");

  // MAINT_CMD holds its fields; START is not set because the engine is not built
  regs_expect_write(16'h700, 32'h0000_0025, 1'b0, "MAINT_CMD fields");
  regs_expect(16'h700, 32'h8000_007F, 32'h0000_0025, "MAINT_CMD readback");
  regs_expect_write(16'h700, 32'h0000_0000, 1'b0, "MAINT_CMD restore");

  // Write-only registers read 0
  regs_expect_write(16'h800, 32'h1, 1'b0, "EVT_SNAPSHOT");
  regs_expect(16'h800, 32'hFFFF_FFFF, 32'h0, "EVT_SNAPSHOT reads 0");

  // No memory traffic has run, so every line counter is 0
  for (int p = 0; p < 8; p++) begin
    for (int word = 0; word < 8; word++) begin
      regs_expect(16'hC00 + 16'(64 * p + 32 * (word / 4) + 4 * (word % 4)), 32'hFFFF_FFFF, 32'h0,
                  $sformatf("line counter %0d word %0d of the idle block", p, word));
    end
  end
  regs_bw_checks();
  regs_expect(16'h00C, 32'hFFFF_FFFF, 32'h0, "COMMIT reads 0");

  // The record ring takes its configuration only while disabled, except a write that only clears EN
  regs_expect_write(16'h500, 32'h0000_0061, 1'b0, "REC_CTRL enable");
  regs_expect(16'h500, 32'h0000_00E1, 32'h0000_0061, "REC_CTRL enabled");
  regs_expect_write(16'h504, 32'h0000_0077, 1'b1, "REC_BASE while enabled");
  regs_expect(16'h504, REGS_MB_MASK, 32'h0, "REC_BASE kept");
  regs_expect_write(16'h508, 32'h0000_0002, 1'b1, "REC_SIZE while enabled");
  regs_expect(16'h508, 32'h0000_00FF, 32'h1, "REC_SIZE kept");
  regs_expect_write(16'h514, 32'h0000_0003, 1'b0, "REC_WMARK while enabled");
  regs_expect(16'h514, 32'h00FF_FFFF, 32'h3, "REC_WMARK written while enabled");
  regs_expect_write(16'h500, 32'h0000_0000, 1'b1, "REC_CTRL clearing more than EN");
  regs_expect_write(16'h500, 32'h0000_0060, 1'b0, "REC_CTRL clear EN only");
  regs_expect(16'h500, 32'h0000_00E1, 32'h0000_0060, "REC_CTRL disabled");
  regs_expect_write(16'h500, 32'h0, 1'b0, "REC_CTRL restore");
  regs_expect_write(16'h514, 32'h0, 1'b0, "REC_WMARK restore");

  // Port 1's record ring follows the same rules, and port 0's is left as it was
  regs_expect_write(16'h520, 32'h0000_00A1, 1'b0, "REC_CTRL[1] enable");
  regs_expect(16'h520, 32'h0000_00E1, 32'h0000_00A1, "REC_CTRL[1] enabled");
  regs_expect(16'h500, 32'h0000_00E1, 32'h0, "REC_CTRL beside REC_CTRL[1]");
  regs_expect(16'h52C, REGS_PTR_MASK, 32'h0, "REC_PROD[1] after enable");
  regs_expect_write(16'h524, 32'h0000_0077, 1'b1, "REC_BASE[1] while enabled");
  regs_expect_write(16'h528, 32'h0000_0002, 1'b1, "REC_SIZE[1] while enabled");
  regs_expect_write(16'h534, 32'h0000_0005, 1'b0, "REC_WMARK[1] while enabled");
  regs_expect(16'h534, 32'h00FF_FFFF, 32'h5, "REC_WMARK[1] written while enabled");
  regs_expect(16'h514, 32'h00FF_FFFF, 32'h0, "REC_WMARK beside REC_WMARK[1]");
  regs_expect_write(16'h530, 32'h0000_0009, 1'b1, "REC_CONS[1] beyond the producer");
  regs_expect_write(16'h520, 32'h0000_0000, 1'b1, "REC_CTRL[1] clearing more than EN");
  regs_expect_write(16'h520, 32'h0000_00A0, 1'b0, "REC_CTRL[1] clear EN only");
  regs_expect(16'h520, 32'h0000_00E1, 32'h0000_00A0, "REC_CTRL[1] disabled");
  regs_expect_write(16'h520, 32'h0, 1'b0, "REC_CTRL[1] restore");
  regs_expect_write(16'h534, 32'h0, 1'b0, "REC_WMARK[1] restore");
  regs_expect_write(16'h03C, 32'h0, 1'b0, "ERRLOG_COUNT clear after REC_CONS[1]");
  regs_expect_write(16'h020, 32'hFFFF_FFFF, 1'b0, "INT_CAUSE clear after REC_CONS[1]");

  $display("regs: %0d registers in the map, %0d checks failed", regs_map.size(), regs_errors);
endtask

// The sequence tracker loads E from the start sequence on enable and resync
task automatic test_regs_channels();
  logic [15:0] base;
  base = 16'h650;
  regs_expect_write(base + 16'h4, 32'hDEAD_BEEF, 1'b0, "CH_START_SEQ[5]");
  regs_expect_write(base + 16'h0, 32'h0000_0001, 1'b0, "CH_CTRL[5] enable");
  regs_expect(base + 16'h0, 32'h0000_0003, 32'h0000_0001, "CH_CTRL[5] enabled");
  regs_expect(base + 16'h8, 32'hFFFF_FFFF, 32'hDEAD_BEEF, "CH_EXPECT[5] after enable");
  regs_expect_write(base + 16'h4, 32'h0000_0100, 1'b0, "CH_START_SEQ[5] new");
  regs_expect(base + 16'h8, 32'hFFFF_FFFF, 32'hDEAD_BEEF, "CH_EXPECT[5] before resync");
  regs_expect_write(base + 16'h0, 32'h0000_0003, 1'b0, "CH_CTRL[5] resync");
  regs_expect(base + 16'h0, 32'h0000_0003, 32'h0000_0001, "CH_CTRL[5] RESYNC reads 0");
  regs_expect(base + 16'h8, 32'hFFFF_FFFF, 32'h0000_0100, "CH_EXPECT[5] after resync");
  regs_expect_write(base + 16'h0, 32'h0, 1'b0, "CH_CTRL[5] restore");
  regs_expect_write(base + 16'h4, 32'h0, 1'b0, "CH_START_SEQ[5] restore");

endtask

initial begin
  if (test_selected("regs_channels")) begin
    wait_ready();
    test_regs_channels();
    finish_test();
  end
end

initial begin
  if (test_selected("regs")) begin
    wait_ready();
    test_regs();
    finish_test();
  end
end
