// ============================================================================
// bw_cap_fills.svh : returned fills of one partition at the MSHR cap
// ============================================================================

localparam logic [19:0] CF_MB = 20'h004;
localparam int CF_WINDOW = 0;
localparam int CF_SLICE = 0;
localparam int CF_LATENCY = 40;

// Cycles in which the slice holds each partition's at-cap bit, read from the
// slice's port because no other output shows it
longint cf_at_cap_cycles[PARTS];

always @(posedge clk) begin
`ifndef HLY_TB_NETLIST
  for (int p = 0; p < PARTS; p++) begin
    if (rst_n && u_dut.g_slice[CF_SLICE].u_slice.o_at_cap[p]) cf_at_cap_cycles[p]++;
  end
`endif
end

// Line `set` of one tag in slice `slice`, from the hash of the specification:
// slice LA[SB-1:0] XOR F, where F folds the tag LA[33:SB+XB] into SB bits
function automatic addr_t cf_line_addr(logic [19:0] mb, int slice, int set);
  int sb;
  int xb;
  logic [33:0] line;
  logic [33:0] tag;
  logic [7:0] fold;
  sb   = $clog2(SLICES);
  xb   = $clog2(SETS);
  line = 34'(mb) << 14;
  tag  = line >> (sb + xb);
  fold = '0;
  for (int i = 0; i < 34 - sb - xb; i++) begin
    if (tag[i]) fold[i%sb] = ~fold[i%sb];
  end
  line = (tag << (sb + xb)) | (34'(set) << sb) | 34'((fold ^ 8'(slice)) & ((8'h1 << sb) - 1));
  return addr_t'(line) << 6;
endfunction

// Four line reads of one tag in sets 0 to 3 of slice 0, by host 0, through a
// cacheable window of the partition in MODE off. Memory answers each fill
// CF_LATENCY cycles after its AR, so the four fills return together and wait
// at the slice's issue stage, where they alone can raise the at-cap bit.
task automatic test_bw_cap_fills();
  hly_axi_txn reads[HOLD_CAP];
  dt_expect expected[HOLD_CAP];
  logic [31:0] value;
  longint earlier[PARTS];
  addr_t addr;
  int part;
  string what;

  if (!$value$plusargs("PART=%d", part)) part = 5;
  what = $sformatf("bw_cap_fills partition %0d", part);
  dt_set_window(CF_WINDOW, win_ctrl(1'b1, 0, 1'b0, part, 1'b0, 1'b0), CF_MB, CF_MB, CF_MB);
  commit_windows(10_000);
  reg_read(16'h0C0 + 16'(4 * part), value);
  if (value !== 32'h0) tb_fail($sformatf("%s: BW_CTRL reads 0x%08h, MODE off expected", what, value));
  g_mem[0].u_mem.set_latency(CF_LATENCY);
  g_mem[1].u_mem.set_latency(CF_LATENCY);
  hosts_gaps(0, 0);
  for (int p = 0; p < PARTS; p++) earlier[p] = cf_at_cap_cycles[p];

  for (int set = 0; set < HOLD_CAP; set++) begin
    addr = cf_line_addr(CF_MB, CF_SLICE, set);
    if (hly_model_slice_of(longint'(addr) >> 6) != CF_SLICE) begin
      tb_fail($sformatf("%s: line 0x%010h maps to slice %0d in the model", what, addr,
                        hly_model_slice_of(longint'(addr) >> 6)));
    end
    reads[set] = make_burst(1'b0, addr, 8'd1, 3'd5, BURST_INCR, 6'(set));
    expected[set] = dt_snapshot(reads[set]);
    host_push(0, reads[set]);
  end
  for (int set = 0; set < HOLD_CAP; set++) begin
    string name;
    name = $sformatf("%s: read of set %0d", what, set);
    dt_wait_done(reads[set], 5_000, name);
    void'(dt_check_read(reads[set], expected[set], 2'b00, name));
    $display("%s: set %0d line 0x%010h, AR at %0d, done at %0d", what, set, reads[set].addr,
             reads[set].t_addr, reads[set].t_done);
  end
  wait_cycles(20);

  for (int p = 0; p < PARTS; p++) begin
    if (cf_at_cap_cycles[p] != earlier[p]) begin
      $display("%s: slice %0d held partition %0d at its MSHR cap in %0d cycles", what, CF_SLICE, p,
               cf_at_cap_cycles[p] - earlier[p]);
    end
    if (p != part && cf_at_cap_cycles[p] != earlier[p]) begin
      tb_fail($sformatf("%s: partition %0d, which has no MSHR, was at the cap of slice %0d", what, p,
                        CF_SLICE));
    end
  end
  if (cf_at_cap_cycles[part] == earlier[part]) begin
    tb_fail($sformatf("%s: the returned fills never raised the at-cap bit of slice %0d", what,
                      CF_SLICE));
  end
  g_mem[0].u_mem.set_latency(MEM_LATENCY);
  g_mem[1].u_mem.set_latency(MEM_LATENCY);
endtask

initial begin
  if (test_selected("bw_cap_fills")) begin
    wait_ready();
    test_bw_cap_fills();
    finish_test();
  end
end
