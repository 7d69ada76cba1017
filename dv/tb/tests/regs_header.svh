// ============================================================================
// regs_header.svh : register map through the software header
// ============================================================================

import "DPI-C" function int hly_regs_map_build(input int slices, input int sets);
import "DPI-C" function void hly_regs_map_entry(
  input int index,
  output int addr,
  output int kind,
  output int mask,
  output int reset,
  output int write_only,
  output int keep
);
import "DPI-C" function string hly_regs_map_name(input int index);
import "DPI-C" function int hly_regs_header_check();

typedef enum int {
  RH_RW      = 0,
  RH_RO      = 1,
  RH_WO      = 2,
  RH_W1C     = 3,
  RH_CONS    = 4,
  RH_CLEAR   = 5,
  RH_COUNTER = 6,
  RH_WIN     = 7,
  RH_BW      = 8
} rh_kind_e;

typedef struct {
  logic [15:0] addr;
  rh_kind_e    kind;
  logic [31:0] mask;
  logic [31:0] reset;
  logic [31:0] write_only;
  logic [31:0] keep;
  string       name;
} rh_entry_t;

localparam logic [31:0] RH_WIN_MODE = 32'h0000_000C;

// BW_CTRL values that would stop a partition's reads are refused
function automatic bit rh_bw_refused(logic [31:0] value);
  logic [1:0] mode;
  mode = value[1:0];
  return (mode == 2'd3) || (mode == 2'd2 && value[13:2] == '0) || (mode != 2'd0 && value[25:16] == '0);
endfunction

localparam logic [15:0] RH_LAST_ADDR = 16'hFFFC;
localparam logic [15:0] RH_DENSE_END = 16'h1000;

rh_entry_t rh_map[$];
int rh_errors = 0;
int rh_checks = 0;

function automatic void rh_fail(string what);
  rh_errors++;
  tb_fail({"regs_header: ", what});
endfunction

function automatic void rh_load();
  int size;
  int addr;
  int kind;
  int mask;
  int reset;
  int write_only;
  int keep;
  size = hly_regs_map_build(int'(SLICES), int'(SETS));
  rh_map.delete();
  for (int i = 0; i < size; i++) begin
    hly_regs_map_entry(i, addr, kind, mask, reset, write_only, keep);
    rh_map.push_back('{16'(addr), rh_kind_e'(kind), 32'(mask), 32'(reset), 32'(write_only),
                       32'(keep), hly_regs_map_name(i)});
  end
endfunction

// A read must answer OKAY, show every undefined bit as 0 and the fields as expected
task automatic rh_expect(rh_entry_t entry, logic [31:0] expected, string what);
  logic [31:0] data;
  logic err;
  rh_checks++;
  u_apb.read(entry.addr, data, err);
  if (err !== 1'b0) rh_fail($sformatf("%s %s: read answered PSLVERR", entry.name, what));
  if ((data & ~entry.mask) !== 32'h0) begin
    rh_fail($sformatf("%s %s: 0x%08h has bits outside the header's fields 0x%08h", entry.name, what,
                      data, entry.mask));
  end
  if ((data & entry.mask) !== (expected & entry.mask & ~entry.write_only)) begin
    rh_fail($sformatf("%s %s: reads 0x%08h, expected 0x%08h", entry.name, what, data & entry.mask,
                      expected & entry.mask & ~entry.write_only));
  end
endtask

task automatic rh_write(rh_entry_t entry, logic [31:0] data, logic expect_err, string what);
  logic err;
  rh_checks++;
  u_apb.write(entry.addr, data, err);
  if (err !== expect_err) begin
    rh_fail($sformatf("%s %s: write of 0x%08h answered PSLVERR %b, expected %b", entry.name, what,
                      data, err, expect_err));
  end
endtask

function automatic bit rh_mapped(logic [15:0] addr);
  foreach (rh_map[i]) if (rh_map[i].addr == addr) return 1'b1;
  return 1'b0;
endfunction

function automatic int rh_find(string name);
  foreach (rh_map[i]) if (rh_map[i].name == name) return i;
  return -1;
endfunction

// ============================================================================
// Test
// ============================================================================

task automatic test_regs_header();
  logic [31:0] patterns[4] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hA5C3_5A3C, 32'h5A3C_A5C3};
  logic [31:0] value;
  logic [31:0] held;
  logic [31:0] data;
  logic err;
  int refused = 0;
  int unmapped = 0;
  int wrong;

  // Header constants, then the map
  wrong = hly_regs_header_check();
  if (wrong != 0) rh_fail($sformatf("%0d header constants differ from the specification", wrong));
  rh_load();
  if (rh_map.size() == 0) rh_fail("the header gives no register");
  regs_wait_status(0, 1'b1, 4 * SETS, "INIT_DONE");

  // Reset values
  foreach (rh_map[i]) begin
    if (rh_map[i].kind != RH_COUNTER) rh_expect(rh_map[i], rh_map[i].reset, "at reset");
  end

  // Counters of the idle block after a snapshot
  rh_write(rh_map[rh_find("EVT_SNAPSHOT")], 32'h1, 1'b0, "snapshot");
  foreach (rh_map[i]) begin
    if (rh_map[i].kind == RH_COUNTER) rh_expect(rh_map[i], 32'h0, "after a snapshot");
  end

  // Read-only registers refuse writes and keep their value
  foreach (rh_map[i]) begin
    if (!(rh_map[i].kind inside {RH_RO, RH_COUNTER})) continue;
    rh_write(rh_map[i], ~rh_map[i].reset, 1'b1, "read-only");
    rh_expect(rh_map[i], rh_map[i].kind == RH_COUNTER ? 32'h0 : rh_map[i].reset,
              "after a refused write");
  end

  // Read-write fields take every pattern, bits kept by the test stay at reset
  foreach (rh_map[i]) begin
    if (!(rh_map[i].kind inside {RH_RW, RH_WIN, RH_BW})) continue;
    held = rh_map[i].reset;
    foreach (patterns[k]) begin
      value = (patterns[k] & ~rh_map[i].keep) | (rh_map[i].reset & rh_map[i].keep);
      if (rh_map[i].kind == RH_WIN && (value & RH_WIN_MODE) == RH_WIN_MODE) begin
        rh_write(rh_map[i], value, 1'b1, "MODE 3");
        rh_expect(rh_map[i], rh_map[i].reset, "after MODE 3");
        value &= ~32'h0000_0004;
      end
      if (rh_map[i].kind == RH_BW && rh_bw_refused(value)) begin
        rh_write(rh_map[i], value, 1'b1, "refused setting");
        rh_expect(rh_map[i], held, "after a refused setting");
        value = {value[31:2], 2'd2} | 32'h0001_0004;
      end
      rh_write(rh_map[i], value, 1'b0, $sformatf("pattern %0d", k));
      rh_expect(rh_map[i], value, $sformatf("pattern %0d", k));
      held = value;
    end
    rh_write(rh_map[i], rh_map[i].reset, 1'b0, "restore");
    rh_expect(rh_map[i], rh_map[i].reset, "restored");
  end

  // Each refused BW_CTRL setting, also through byte strobes
  begin
    rh_entry_t bw;
    bw = rh_map[rh_find("BW_CTRL[3]")];
    rh_write(bw, 32'h0000_0002 | 32'h0001_0000, 1'b1, "hard with RATE 0");
    rh_write(bw, 32'h0000_0001 | 32'h0000_0004, 1'b1, "soft with BURST 0");
    rh_write(bw, 32'h0000_0000, 1'b0, "off with BURST 0");
    rh_write(bw, 32'h0040_0006, 1'b0, "hard, RATE 1, BURST 64");
    rh_expect(bw, 32'h0040_0006, "hard, RATE 1, BURST 64");
    rh_checks++;
    u_apb.write_strb(bw.addr, 32'h0000_0003, 4'b0001, err);
    if (err !== 1'b1) rh_fail("BW_CTRL[3]: MODE 3 through the low strobe answered OKAY");
    rh_checks++;
    u_apb.write_strb(bw.addr, 32'h0000_0000, 4'b0100, err);
    if (err !== 1'b1) rh_fail("BW_CTRL[3]: BURST 0 through its strobe answered OKAY");
    rh_expect(bw, 32'h0040_0006, "after refused strobed writes");
    rh_write(bw, bw.reset, 1'b0, "restore");
  end

  // Consumer pointers of disabled rings take 0 and refuse any other value
  foreach (rh_map[i]) begin
    if (rh_map[i].kind != RH_CONS) continue;
    rh_write(rh_map[i], 32'h0, 1'b0, "equal to the producer");
    rh_write(rh_map[i], 32'h1, 1'b1, "past the producer");
    rh_write(rh_map[i], 32'h8000_0000, 1'b1, "other wrap");
    refused += 2;
    rh_expect(rh_map[i], 32'h0, "after refused writes");
  end

  // The refused consumer writes are in the log, and any write clears it
  begin
    int info;
    int count;
    int cause;
    info  = rh_find("ERRLOG_INFO");
    count = rh_find("ERRLOG_COUNT");
    cause = rh_find("INT_CAUSE");
    rh_expect(rh_map[info], 32'h8000_050A, "after refused consumer writes");
    rh_expect(rh_map[count], 32'h8000_0000 | 32'(refused), "after refused consumer writes");
    rh_expect(rh_map[cause], 32'h0000_0400, "after refused consumer writes");
    rh_write(rh_map[count], 32'h0, 1'b0, "clear");
    rh_expect(rh_map[count], 32'h0, "cleared");
    rh_expect(rh_map[info], 32'h0, "cleared");
    rh_expect(rh_map[rh_find("ERRLOG_ADDR_LO")], 32'h0, "cleared");
    rh_write(rh_map[cause], 32'hFFFF_FFFF, 1'b0, "write 1 to clear");
    rh_expect(rh_map[cause], 32'h0, "cleared");
  end

  // Write-only registers take a write and read 0
  rh_write(rh_map[rh_find("COMMIT")], 32'h0, 1'b0, "write of 0");
  rh_write(rh_map[rh_find("EVT_SNAPSHOT")], 32'h1, 1'b0, "snapshot");

  // Every other word address answers PSLVERR both ways
  for (int addr = 0; addr <= int'(RH_LAST_ADDR); addr += (addr < int'(RH_DENSE_END)) ? 4 : 64) begin
    if (rh_mapped(16'(addr))) continue;
    unmapped++;
    u_apb.read(16'(addr), data, err);
    if (err !== 1'b1) rh_fail($sformatf("read of unmapped 0x%04h answered OKAY", addr));
    u_apb.write(16'(addr), 32'hFFFF_FFFF, err);
    if (err !== 1'b1) rh_fail($sformatf("write of unmapped 0x%04h answered OKAY", addr));
  end

  // Nothing moved
  foreach (rh_map[i]) begin
    rh_expect(rh_map[i], rh_map[i].kind == RH_COUNTER ? 32'h0 : rh_map[i].reset, "at the end");
  end
  $display("regs_header: %0d registers from the header, %0d unmapped addresses, %0d checks, %0d failed",
           rh_map.size(), unmapped, rh_checks, rh_errors);
endtask

initial begin
  if (test_selected("regs_header")) begin
    wait_ready();
    test_regs_header();
    finish_test();
  end
end
