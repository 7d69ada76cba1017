// ============================================================================
// hly_tb.sv : top-level testbench of hly_llc
// ============================================================================

`timescale 1ns / 1ps

`ifndef HLY_TB_SLICES
`define HLY_TB_SLICES 8
`endif
`ifndef HLY_TB_SETS
`define HLY_TB_SETS 64
`endif

module hly_tb;
  import hly_pkg::*;
  import hly_model_pkg::*;
  import hly_axi_host_pkg::*;
  import hly_stash_pkg::*;

  parameter int unsigned SLICES = `HLY_TB_SLICES;
  parameter int unsigned SETS = `HLY_TB_SETS;

  localparam int unsigned MEM_LATENCY = 54;

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  longint watchdog_limit = 2_000_000;
  int     tb_errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog_limit) begin
      $fatal(1, "watchdog: no end of test after %0d cycles", cycle);
    end
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic [       HOSTS-1:0]                   host_awvalid;
  logic [       HOSTS-1:0]                   host_awready;
  logic [       HOSTS-1:0][   HOST_ID_W-1:0] host_awid;
  logic [       HOSTS-1:0][        PA_W-1:0] host_awaddr;
  logic [       HOSTS-1:0][             7:0] host_awlen;
  logic [       HOSTS-1:0][             2:0] host_awsize;
  logic [       HOSTS-1:0][             1:0] host_awburst;
  logic [       HOSTS-1:0]                   host_awlock;
  logic [       HOSTS-1:0][             3:0] host_awcache;
  logic [       HOSTS-1:0][             2:0] host_awprot;
  logic [       HOSTS-1:0][             3:0] host_awqos;
  logic [       HOSTS-1:0][ HOST_USER_W-1:0] host_awuser;
  logic [       HOSTS-1:0]                   host_wvalid;
  logic [       HOSTS-1:0]                   host_wready;
  logic [       HOSTS-1:0][ HOST_DATA_W-1:0] host_wdata;
  logic [       HOSTS-1:0][ HOST_STRB_W-1:0] host_wstrb;
  logic [       HOSTS-1:0]                   host_wlast;
  logic [       HOSTS-1:0]                   host_bvalid;
  logic [       HOSTS-1:0]                   host_bready;
  logic [       HOSTS-1:0][   HOST_ID_W-1:0] host_bid;
  logic [       HOSTS-1:0][             1:0] host_bresp;
  logic [       HOSTS-1:0]                   host_arvalid;
  logic [       HOSTS-1:0]                   host_arready;
  logic [       HOSTS-1:0][   HOST_ID_W-1:0] host_arid;
  logic [       HOSTS-1:0][        PA_W-1:0] host_araddr;
  logic [       HOSTS-1:0][             7:0] host_arlen;
  logic [       HOSTS-1:0][             2:0] host_arsize;
  logic [       HOSTS-1:0][             1:0] host_arburst;
  logic [       HOSTS-1:0]                   host_arlock;
  logic [       HOSTS-1:0][             3:0] host_arcache;
  logic [       HOSTS-1:0][             2:0] host_arprot;
  logic [       HOSTS-1:0][             3:0] host_arqos;
  logic [       HOSTS-1:0][ HOST_USER_W-1:0] host_aruser;
  logic [       HOSTS-1:0]                   host_rvalid;
  logic [       HOSTS-1:0]                   host_rready;
  logic [       HOSTS-1:0][   HOST_ID_W-1:0] host_rid;
  logic [       HOSTS-1:0][ HOST_DATA_W-1:0] host_rdata;
  logic [       HOSTS-1:0][             1:0] host_rresp;
  logic [       HOSTS-1:0]                   host_rlast;

  logic [   MEM_PORTS-1:0]                   mem_awvalid;
  logic [   MEM_PORTS-1:0]                   mem_awready;
  logic [   MEM_PORTS-1:0][    MEM_ID_W-1:0] mem_awid;
  logic [   MEM_PORTS-1:0][        PA_W-1:0] mem_awaddr;
  logic [   MEM_PORTS-1:0][             7:0] mem_awlen;
  logic [   MEM_PORTS-1:0][             2:0] mem_awsize;
  logic [   MEM_PORTS-1:0][             1:0] mem_awburst;
  logic [   MEM_PORTS-1:0]                   mem_wvalid;
  logic [   MEM_PORTS-1:0]                   mem_wready;
  logic [   MEM_PORTS-1:0][  MEM_DATA_W-1:0] mem_wdata;
  logic [   MEM_PORTS-1:0][  MEM_STRB_W-1:0] mem_wstrb;
  logic [   MEM_PORTS-1:0]                   mem_wlast;
  logic [   MEM_PORTS-1:0]                   mem_bvalid;
  logic [   MEM_PORTS-1:0]                   mem_bready;
  logic [   MEM_PORTS-1:0][    MEM_ID_W-1:0] mem_bid;
  logic [   MEM_PORTS-1:0][             1:0] mem_bresp;
  logic [   MEM_PORTS-1:0]                   mem_arvalid;
  logic [   MEM_PORTS-1:0]                   mem_arready;
  logic [   MEM_PORTS-1:0][    MEM_ID_W-1:0] mem_arid;
  logic [   MEM_PORTS-1:0][        PA_W-1:0] mem_araddr;
  logic [   MEM_PORTS-1:0][             7:0] mem_arlen;
  logic [   MEM_PORTS-1:0][             2:0] mem_arsize;
  logic [   MEM_PORTS-1:0][             1:0] mem_arburst;
  logic [   MEM_PORTS-1:0]                   mem_rvalid;
  logic [   MEM_PORTS-1:0]                   mem_rready;
  logic [   MEM_PORTS-1:0][    MEM_ID_W-1:0] mem_rid;
  logic [   MEM_PORTS-1:0][  MEM_DATA_W-1:0] mem_rdata;
  logic [   MEM_PORTS-1:0][             1:0] mem_rresp;
  logic [   MEM_PORTS-1:0]                   mem_rlast;

  logic                                      apb_psel;
  logic                                      apb_penable;
  logic                                      apb_pwrite;
  logic [  APB_ADDR_W-1:0]                   apb_paddr;
  logic [  APB_DATA_W-1:0]                   apb_pwdata;
  logic [APB_DATA_W/8-1:0]                   apb_pstrb;
  logic [             2:0]                   apb_pprot;
  logic                                      apb_pready;
  logic [  APB_DATA_W-1:0]                   apb_prdata;
  logic                                      apb_pslverr;

  logic [ STASH_PORTS-1:0]                   stash_tvalid;
  logic [ STASH_PORTS-1:0]                   stash_tready;
  logic [ STASH_PORTS-1:0][STASH_DATA_W-1:0] stash_tdata;
  logic [ STASH_PORTS-1:0][STASH_KEEP_W-1:0] stash_tkeep;
  logic [ STASH_PORTS-1:0]                   stash_tlast;
  logic [ STASH_PORTS-1:0][STASH_USER_W-1:0] stash_tuser;
  logic                                      irq;

  // A netlist has its parameters built in
`ifdef HLY_TB_NETLIST
  hly_llc u_dut (
`else
  hly_llc #(
      .SLICES(SLICES),
      .SETS  (SETS)
  ) u_dut (
`endif
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_host_awvalid(host_awvalid),
      .o_host_awready(host_awready),
      .i_host_awid   (host_awid),
      .i_host_awaddr (host_awaddr),
      .i_host_awlen  (host_awlen),
      .i_host_awsize (host_awsize),
      .i_host_awburst(host_awburst),
      .i_host_awlock (host_awlock),
      .i_host_awcache(host_awcache),
      .i_host_awprot (host_awprot),
      .i_host_awqos  (host_awqos),
      .i_host_awuser (host_awuser),
      .i_host_wvalid (host_wvalid),
      .o_host_wready (host_wready),
      .i_host_wdata  (host_wdata),
      .i_host_wstrb  (host_wstrb),
      .i_host_wlast  (host_wlast),
      .o_host_bvalid (host_bvalid),
      .i_host_bready (host_bready),
      .o_host_bid    (host_bid),
      .o_host_bresp  (host_bresp),
      .i_host_arvalid(host_arvalid),
      .o_host_arready(host_arready),
      .i_host_arid   (host_arid),
      .i_host_araddr (host_araddr),
      .i_host_arlen  (host_arlen),
      .i_host_arsize (host_arsize),
      .i_host_arburst(host_arburst),
      .i_host_arlock (host_arlock),
      .i_host_arcache(host_arcache),
      .i_host_arprot (host_arprot),
      .i_host_arqos  (host_arqos),
      .i_host_aruser (host_aruser),
      .o_host_rvalid (host_rvalid),
      .i_host_rready (host_rready),
      .o_host_rid    (host_rid),
      .o_host_rdata  (host_rdata),
      .o_host_rresp  (host_rresp),
      .o_host_rlast  (host_rlast),
      .i_stash_tvalid(stash_tvalid),
      .o_stash_tready(stash_tready),
      .i_stash_tdata (stash_tdata),
      .i_stash_tkeep (stash_tkeep),
      .i_stash_tlast (stash_tlast),
      .i_stash_tuser (stash_tuser),
      .o_mem_awvalid (mem_awvalid),
      .i_mem_awready (mem_awready),
      .o_mem_awid    (mem_awid),
      .o_mem_awaddr  (mem_awaddr),
      .o_mem_awlen   (mem_awlen),
      .o_mem_awsize  (mem_awsize),
      .o_mem_awburst (mem_awburst),
      .o_mem_wvalid  (mem_wvalid),
      .i_mem_wready  (mem_wready),
      .o_mem_wdata   (mem_wdata),
      .o_mem_wstrb   (mem_wstrb),
      .o_mem_wlast   (mem_wlast),
      .i_mem_bvalid  (mem_bvalid),
      .o_mem_bready  (mem_bready),
      .i_mem_bid     (mem_bid),
      .i_mem_bresp   (mem_bresp),
      .o_mem_arvalid (mem_arvalid),
      .i_mem_arready (mem_arready),
      .o_mem_arid    (mem_arid),
      .o_mem_araddr  (mem_araddr),
      .o_mem_arlen   (mem_arlen),
      .o_mem_arsize  (mem_arsize),
      .o_mem_arburst (mem_arburst),
      .i_mem_rvalid  (mem_rvalid),
      .o_mem_rready  (mem_rready),
      .i_mem_rid     (mem_rid),
      .i_mem_rdata   (mem_rdata),
      .i_mem_rresp   (mem_rresp),
      .i_mem_rlast   (mem_rlast),
      .i_apb_psel    (apb_psel),
      .i_apb_penable (apb_penable),
      .i_apb_pwrite  (apb_pwrite),
      .i_apb_paddr   (apb_paddr),
      .i_apb_pwdata  (apb_pwdata),
      .i_apb_pstrb   (apb_pstrb),
      .i_apb_pprot   (apb_pprot),
      .o_apb_pready  (apb_pready),
      .o_apb_prdata  (apb_prdata),
      .o_apb_pslverr (apb_pslverr),
      .o_irq         (irq)
  );

  // ==========================================================================
  // Host BFMs
  // ==========================================================================

  for (genvar h = 0; h < HOSTS; h++) begin : g_host
    hly_axi_host_bfm #(
        .PORT(h),
        .ID_W(HOST_ID_W)
    ) u_host (
        .i_clk    (clk),
        .i_rst_n  (rst_n),
        .o_awvalid(host_awvalid[h]),
        .i_awready(host_awready[h]),
        .o_awid   (host_awid[h]),
        .o_awaddr (host_awaddr[h]),
        .o_awlen  (host_awlen[h]),
        .o_awsize (host_awsize[h]),
        .o_awburst(host_awburst[h]),
        .o_awlock (host_awlock[h]),
        .o_awcache(host_awcache[h]),
        .o_awprot (host_awprot[h]),
        .o_awqos  (host_awqos[h]),
        .o_awuser (host_awuser[h]),
        .o_wvalid (host_wvalid[h]),
        .i_wready (host_wready[h]),
        .o_wdata  (host_wdata[h]),
        .o_wstrb  (host_wstrb[h]),
        .o_wlast  (host_wlast[h]),
        .i_bvalid (host_bvalid[h]),
        .o_bready (host_bready[h]),
        .i_bid    (host_bid[h]),
        .i_bresp  (host_bresp[h]),
        .o_arvalid(host_arvalid[h]),
        .i_arready(host_arready[h]),
        .o_arid   (host_arid[h]),
        .o_araddr (host_araddr[h]),
        .o_arlen  (host_arlen[h]),
        .o_arsize (host_arsize[h]),
        .o_arburst(host_arburst[h]),
        .o_arlock (host_arlock[h]),
        .o_arcache(host_arcache[h]),
        .o_arprot (host_arprot[h]),
        .o_arqos  (host_arqos[h]),
        .o_aruser (host_aruser[h]),
        .i_rvalid (host_rvalid[h]),
        .o_rready (host_rready[h]),
        .i_rid    (host_rid[h]),
        .i_rdata  (host_rdata[h]),
        .i_rresp  (host_rresp[h]),
        .i_rlast  (host_rlast[h])
    );
  end

  // ==========================================================================
  // Memory BFMs
  // ==========================================================================

  for (genvar p = 0; p < MEM_PORTS; p++) begin : g_mem
    hly_mem_bfm #(
        .ID_W   (MEM_ID_W),
        .DATA_W (MEM_DATA_W),
        .LATENCY(MEM_LATENCY),
        .PORT   (p)
    ) u_mem (
        .i_clk    (clk),
        .i_rst_n  (rst_n),
        .i_awvalid(mem_awvalid[p]),
        .o_awready(mem_awready[p]),
        .i_awid   (mem_awid[p]),
        .i_awaddr (mem_awaddr[p]),
        .i_awlen  (mem_awlen[p]),
        .i_awsize (mem_awsize[p]),
        .i_awburst(mem_awburst[p]),
        .i_wvalid (mem_wvalid[p]),
        .o_wready (mem_wready[p]),
        .i_wdata  (mem_wdata[p]),
        .i_wstrb  (mem_wstrb[p]),
        .i_wlast  (mem_wlast[p]),
        .o_bvalid (mem_bvalid[p]),
        .i_bready (mem_bready[p]),
        .o_bid    (mem_bid[p]),
        .o_bresp  (mem_bresp[p]),
        .i_arvalid(mem_arvalid[p]),
        .o_arready(mem_arready[p]),
        .i_arid   (mem_arid[p]),
        .i_araddr (mem_araddr[p]),
        .i_arlen  (mem_arlen[p]),
        .i_arsize (mem_arsize[p]),
        .i_arburst(mem_arburst[p]),
        .o_rvalid (mem_rvalid[p]),
        .i_rready (mem_rready[p]),
        .o_rid    (mem_rid[p]),
        .o_rdata  (mem_rdata[p]),
        .o_rresp  (mem_rresp[p]),
        .o_rlast  (mem_rlast[p])
    );
  end

  // ==========================================================================
  // Stash BFMs
  // ==========================================================================

  hly_stash_bfm #(
      .PORT(0)
  ) u_stash (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_tvalid(stash_tvalid[0]),
      .i_tready(stash_tready[0]),
      .o_tdata (stash_tdata[0]),
      .o_tkeep (stash_tkeep[0]),
      .o_tlast (stash_tlast[0]),
      .o_tuser (stash_tuser[0])
  );

  hly_stash_bfm #(
      .PORT(1)
  ) u_stash1 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_tvalid(stash_tvalid[1]),
      .i_tready(stash_tready[1]),
      .o_tdata (stash_tdata[1]),
      .o_tkeep (stash_tkeep[1]),
      .o_tlast (stash_tlast[1]),
      .o_tuser (stash_tuser[1])
  );

  // ==========================================================================
  // APB BFM
  // ==========================================================================

  hly_apb_bfm u_apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_psel   (apb_psel),
      .o_penable(apb_penable),
      .o_pwrite (apb_pwrite),
      .o_paddr  (apb_paddr),
      .o_pwdata (apb_pwdata),
      .o_pstrb  (apb_pstrb),
      .o_pprot  (apb_pprot),
      .i_pready (apb_pready),
      .i_prdata (apb_prdata),
      .i_pslverr(apb_pslverr)
  );

  // Cover points probe the design's hierarchy, which a netlist lacks
`ifndef HLY_TB_NETLIST
  hly_tb_cover #(
      .SLICES(SLICES)
  ) u_cover ();
`endif

  // ==========================================================================
  // Test services
  // ==========================================================================

  string test_name = "";
  int    tests_claimed = 0;
  bit    tb_ready = 1'b0;
  bit    test_ended = 1'b0;

  function automatic void tb_fail(string msg);
    tb_errors++;
    $error("tb @%0d: %s", cycle, msg);
  endfunction

  // Each test file claims its name at time zero
  function automatic bit test_selected(string name);
    string wanted;
    if (!$value$plusargs("TEST=%s", wanted)) wanted = "";
    if (wanted != name) return 1'b0;
    test_name = name;
    tests_claimed++;
    return 1'b1;
  endfunction

  // A test waits on the level, not on the clock. It then resumes after the
  // write of tb_ready in the same time step, whichever of the two processes
  // the clock edge wakes first.
  task automatic wait_ready();
    wait (tb_ready);
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Host access by index
  function automatic void host_push(int h, hly_axi_txn txn);
    case (h)
      0: g_host[0].u_host.push(txn);
      1: g_host[1].u_host.push(txn);
      2: g_host[2].u_host.push(txn);
      default: g_host[3].u_host.push(txn);
    endcase
  endfunction

  function automatic int unsigned host_queued(int h);
    case (h)
      0: return g_host[0].u_host.aw_queue.size() + g_host[0].u_host.ar_queue.size();
      1: return g_host[1].u_host.aw_queue.size() + g_host[1].u_host.ar_queue.size();
      2: return g_host[2].u_host.aw_queue.size() + g_host[2].u_host.ar_queue.size();
      default: return g_host[3].u_host.aw_queue.size() + g_host[3].u_host.ar_queue.size();
    endcase
  endfunction

  function automatic int unsigned hosts_pending();
    return g_host[0].u_host.pending() + g_host[1].u_host.pending() + g_host[2].u_host.pending() +
        g_host[3].u_host.pending();
  endfunction

  function automatic int host_errors();
    return g_host[0].u_host.errors + g_host[1].u_host.errors + g_host[2].u_host.errors +
        g_host[3].u_host.errors;
  endfunction

  function automatic void hosts_backpressure(int unsigned rready, int unsigned bready);
    g_host[0].u_host.set_backpressure(rready, bready);
    g_host[1].u_host.set_backpressure(rready, bready);
    g_host[2].u_host.set_backpressure(rready, bready);
    g_host[3].u_host.set_backpressure(rready, bready);
  endfunction

  function automatic void hosts_gaps(int unsigned addr, int unsigned w);
    g_host[0].u_host.set_gaps(addr, w);
    g_host[1].u_host.set_gaps(addr, w);
    g_host[2].u_host.set_gaps(addr, w);
    g_host[3].u_host.set_gaps(addr, w);
  endfunction

  function automatic void hosts_late_w(int unsigned percent, int unsigned cycles);
    g_host[0].u_host.set_late_w(percent, cycles);
    g_host[1].u_host.set_late_w(percent, cycles);
    g_host[2].u_host.set_late_w(percent, cycles);
    g_host[3].u_host.set_late_w(percent, cycles);
  endfunction

  function automatic void hosts_outstanding(int unsigned reads, int unsigned writes);
    g_host[0].u_host.set_outstanding(reads, writes);
    g_host[1].u_host.set_outstanding(reads, writes);
    g_host[2].u_host.set_outstanding(reads, writes);
    g_host[3].u_host.set_outstanding(reads, writes);
  endfunction

  task automatic hosts_wait_idle(longint limit);
    longint start;
    start = cycle;
    while (hosts_pending() != 0) begin
      if (cycle - start > limit) begin
        tb_fail($sformatf(
                "hosts not idle after %0d cycles, %0d transactions open", limit, hosts_pending()));
        return;
      end
      @(posedge clk);
    end
  endtask

  // Memory error ranges go to both memory BFMs and the model
  function automatic void mem_rd_err(addr_t lo, addr_t hi, logic [1:0] resp);
    g_mem[0].u_mem.set_rd_err_range(lo, hi, resp);
    g_mem[1].u_mem.set_rd_err_range(lo, hi, resp);
    hly_model_mem_rd_err(longint'(lo), longint'(hi), int'(resp));
  endfunction

  function automatic void mem_wr_err(addr_t lo, addr_t hi, logic [1:0] resp);
    g_mem[0].u_mem.set_wr_err_range(lo, hi, resp);
    g_mem[1].u_mem.set_wr_err_range(lo, hi, resp);
    hly_model_mem_wr_err(longint'(lo), longint'(hi), int'(resp));
  endfunction

  // ==========================================================================
  // Slice test hooks
  // ==========================================================================

  typedef enum int {
    HOOK_DATA,
    HOOK_TAG
  } hook_e;

`ifndef HLY_TB_NETLIST
  // Hierarchical names take constant indices. A block for each of the eight
  // slices of the largest build keeps every name below valid in smaller ones.
  localparam int unsigned HOOK_SLICES = 8;

  for (genvar s = 0; s < HOOK_SLICES; s++) begin : g_hook
    if (s < SLICES) begin : g_flip
      task automatic flip(hook_e hook, int set, int way, int bit_index);
        if (hook == HOOK_TAG) u_dut.g_slice[s].u_slice.inject_tag_flip(set, way, bit_index);
        else u_dut.g_slice[s].u_slice.inject_data_flip(set, way, bit_index);
      endtask
    end else begin : g_flip
      task automatic flip(hook_e hook, int set, int way, int bit_index);
        tb_fail($sformatf("bit flip in slice %0d of a build with %0d slices", s, SLICES));
      endtask
    end
  end
`endif

  task automatic slice_flip(hook_e hook, int slice, int set, int way, int bit_index);
`ifdef HLY_TB_NETLIST
    $fatal(1, "array error injection needs the RTL slices");
`else
    case (slice)
      0: g_hook[0].g_flip.flip(hook, set, way, bit_index);
      1: g_hook[1].g_flip.flip(hook, set, way, bit_index);
      2: g_hook[2].g_flip.flip(hook, set, way, bit_index);
      3: g_hook[3].g_flip.flip(hook, set, way, bit_index);
      4: g_hook[4].g_flip.flip(hook, set, way, bit_index);
      5: g_hook[5].g_flip.flip(hook, set, way, bit_index);
      6: g_hook[6].g_flip.flip(hook, set, way, bit_index);
      7: g_hook[7].g_flip.flip(hook, set, way, bit_index);
      default: tb_fail($sformatf("bit flip in slice %0d", slice));
    endcase
`endif
  endtask

  // ==========================================================================
  // Registers
  // ==========================================================================

  // Every transfer has one wait state, and a write takes effect in its first
  // access cycle, the cycle before the one in which the transfer ends
  localparam int unsigned APB_WAITS = 1;

  function automatic longint apb_access_cycle();
    return cycle - longint'(u_apb.last_waits);
  endfunction

  // A write whose PSLVERR the model predicts is checked against it
  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data);
    logic err;
    int   predicted;
    u_apb.write(addr, data, err);
    predicted = hly_model_apb_write(int'(addr), int'(data), 'hF, apb_access_cycle());

    // A consumer pointer write racing the producer is told its outcome
    if (predicted == -2) hly_model_apb_result(int'(addr), int'(data), 'hF, int'(err));
    if (predicted >= 0 && err !== 1'(predicted)) begin
      tb_fail($sformatf(
              "APB write 0x%04h = 0x%08h: PSLVERR %b, expected %0d", addr, data, err, predicted));
    end
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    logic err;
    int   predicted;
    u_apb.read(addr, data, err);
    if (hly_model_apb_read(int'(addr), predicted) != 0 && data !== 32'(predicted)) begin
      tb_fail($sformatf("APB read 0x%04h = 0x%08h, expected 0x%08h", addr, data, predicted));
    end
    if (err !== 1'b0) tb_fail($sformatf("APB read 0x%04h answered PSLVERR", addr));
  endtask

  task automatic set_window(int w, logic [31:0] ctrl, logic [19:0] base, logic [19:0] limit,
                            logic [19:0] remap);
    reg_write(16'h100 + 16'(16 * w), ctrl);
    reg_write(16'h104 + 16'(16 * w), 32'(base));
    reg_write(16'h108 + 16'(16 * w), 32'(limit));
    reg_write(16'h10C + 16'(16 * w), 32'(remap));
  endtask

  // Commit the shadow windows and wait for the swap
  task automatic commit_windows(longint limit);
    logic [31:0] status;
    longint start;
    reg_write(16'h00C, 32'h1);
    start = cycle;
    do begin
      reg_read(16'h008, status);
      if (cycle - start > limit) begin
        tb_fail($sformatf("commit still pending after %0d cycles", limit));
        break;
      end
    end while (status[1]);
    hly_model_commit_done();
    $display("commit written at cycle %0d, swap seen by cycle %0d", start, cycle);
  endtask

  // Window control words
  function automatic logic [31:0] win_ctrl(bit cacheable, int mode, bit iso, int part, bit nt,
                                           bit discard);
    return 32'(1) | (32'(cacheable) << 1) | (32'(mode) << 2) | (32'(iso) << 4) | (32'(part) << 5) |
        (32'(nt) << 11) | (32'(discard) << 12);
  endfunction

  // Reset the block at `cycles` rising edges in the middle of whatever runs.
  // Every open transaction is dropped, and the model keeps only what memory
  // holds.
  task automatic reset_block(int unsigned cycles);
    logic [31:0] value;
    longint start;
    rst_n <= 1'b0;
    @(posedge clk);
    g_host[0].u_host.flush();
    g_host[1].u_host.flush();
    g_host[2].u_host.flush();
    g_host[3].u_host.flush();
    u_stash.flush();
    u_stash1.flush();
    hly_model_forget();
    repeat (cycles - 1) @(posedge clk);
    rst_n <= 1'b1;
    start = cycle;
    do begin
      reg_read(16'h008, value);
      if (cycle - start > 20 * longint'(SETS) + 1000) begin
        tb_fail("STATUS.INIT_DONE not set after reset");
        break;
      end
    end while (!value[0]);
  endtask

  // ==========================================================================
  // Start and end of a test
  // ==========================================================================

  task automatic finish_test();
    int errors;
    hosts_wait_idle(200_000);
    for (int h = 0; h < HOSTS; h++) begin
      case (h)
        0: g_host[0].u_host.report();
        1: g_host[1].u_host.report();
        2: g_host[2].u_host.report();
        default: g_host[3].u_host.report();
      endcase
    end
    g_mem[0].u_mem.print_stats();
    g_mem[1].u_mem.print_stats();
    errors = tb_errors + host_errors();
    $display("%s: %0d errors after %0d cycles", test_name, errors, cycle);
    if (errors == 0) $display("TEST PASSED");
    test_ended = 1'b1;
    $finish;
  endtask

  // A run stopped by the simulator's error limit, a fatal error or the
  // watchdog never reaches the end of its test. This is a final block because
  // a new process would take a seed and change every test's random stimulus.
  final begin
    if (!test_ended) begin
      $display("TEST FAILED: %s stopped at cycle %0d before its end, %0d testbench errors",
               test_name, cycle, tb_errors + host_errors());
    end
  end

  initial begin
    logic   [31:0] value;
    longint        start;
    void'($value$plusargs("WATCHDOG=%d", watchdog_limit));
    hly_model_reset();
    hly_model_config(int'(SLICES), int'(SETS));

    repeat (10) @(posedge clk);
    if (tests_claimed != 1) begin
      $fatal(1, "plusarg +TEST=<name> names no test of this testbench");
    end
    rst_n <= 1'b1;

    // Initialization walk of every slice
    reg_read(16'h000, value);
    if (value !== 32'h484C_5901) tb_fail($sformatf("ID register 0x%08h", value));
    start = cycle;
    do begin
      reg_read(16'h008, value);
      if (cycle - start > 20 * longint'(SETS) + 1000) begin
        $fatal(1, "STATUS.INIT_DONE not set %0d cycles after reset", cycle - start);
      end
    end while (!value[0]);
    tb_ready = 1'b1;
  end

  // ==========================================================================
  // Control outputs after reset
  // ==========================================================================

  // Checked from the second edge with reset released, so a netlist that
  // starts from unknown flops must have cleared every handshake by then
  localparam int unsigned CONTROL_W = 5 * HOSTS + 5 * MEM_PORTS + STASH_PORTS + 2;

  logic [          1:0] rst_history = 2'b00;
  bit                   unknown_seen = 1'b0;
  logic [CONTROL_W-1:0] control_outputs;
  logic                 control_unknown;

  assign control_outputs = {
    host_awready,
    host_wready,
    host_bvalid,
    host_arready,
    host_rvalid,
    mem_awvalid,
    mem_wvalid,
    mem_bready,
    mem_arvalid,
    mem_rready,
    stash_tready,
    apb_pready,
    irq
  };
  assign control_unknown = $isunknown(control_outputs);

  function automatic int unsigned unknown_bits(logic [CONTROL_W-1:0] value);
    unknown_bits = 0;
    for (int i = 0; i < CONTROL_W; i++) unknown_bits += int'($isunknown(value[i]));
  endfunction

  always @(posedge clk) begin
    rst_history <= {rst_history[0], rst_n};

`ifdef HLY_TB_NETLIST
    // A netlist must start from unknown flops, or the check below proves
    // nothing. The outputs are sampled ahead of the first edge, which applies
    // reset. A delay in the main process instead would reorder the processes
    // at later edges and start the test a cycle later than on RTL.
    if (cycle == 0) begin
      $display("control outputs unknown before the first clock edge: %0d of %0d bits",
               unknown_bits($sampled(control_outputs)), CONTROL_W);
      if (!$sampled(control_unknown)) tb_fail("every control output known before reset");
    end
`endif

    if (rst_history == 2'b11 && control_unknown && !unknown_seen) begin
      unknown_seen = 1'b1;
      tb_fail("X on a valid, ready or interrupt output after reset");
    end
  end

  // ==========================================================================
  // Memory write checks
  // ==========================================================================

  // Every beat the memory BFMs write is checked against the model's write
  // history while the checks are on
  bit     mem_checks = 1'b0;
  longint mem_beats_checked = 0;

  function automatic void mem_write_checks_on();
    mem_checks = 1'b1;
    g_mem[0].u_mem.log_writes = 1'b1;
    g_mem[1].u_mem.log_writes = 1'b1;
  endfunction

  function automatic void mem_write_check(addr_t addr, logic [511:0] data, logic [63:0] strb);
    mem_beats_checked++;
    if (hly_model_mem_write_check(longint'(addr), data, strb) != 0) tb_fail(hly_model_msg());
  endfunction

  function automatic void mem_writes_drain();
    while (g_mem[0].u_mem.write_log.size() != 0) begin
      mem_write_check(g_mem[0].u_mem.write_log[0].addr, g_mem[0].u_mem.write_log[0].data,
                      g_mem[0].u_mem.write_log[0].strb);
      void'(g_mem[0].u_mem.write_log.pop_front());
    end
    while (g_mem[1].u_mem.write_log.size() != 0) begin
      mem_write_check(g_mem[1].u_mem.write_log[0].addr, g_mem[1].u_mem.write_log[0].data,
                      g_mem[1].u_mem.write_log[0].strb);
      void'(g_mem[1].u_mem.write_log.pop_front());
    end
  endfunction

  always @(negedge clk) begin
    if (mem_checks) mem_writes_drain();
  end

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Test groups can be left out of a build, which keeps Verilator's output small
  `include "tests/maint_common.svh"
`ifndef HLY_TB_SKIP_TRAFFIC
  `include "tests/random.svh"
  `include "tests/target2.svh"
  `include "tests/maint_random.svh"
`endif
`ifndef HLY_TB_SKIP_REGS
  `include "tests/regs.svh"
  `include "tests/regs_header.svh"
  `include "tests/commit_wait.svh"
  `include "tests/recommit_misses.svh"
`endif
`ifndef HLY_TB_SKIP_DIRECTED
  `define HLY_TB_DIRECTED_COMMON
`endif
`ifndef HLY_TB_SKIP_STASH
  `define HLY_TB_DIRECTED_COMMON
`endif
`ifdef HLY_TB_DIRECTED_COMMON
  `include "tests/directed_common.svh"
`endif
`ifndef HLY_TB_SKIP_STASH
  `include "tests/stash_common.svh"
  `include "tests/race_common.svh"
  `include "tests/stash_basic.svh"
  `include "tests/stash_faults.svh"
  `include "tests/stash_policy.svh"
  `include "tests/stash_corners.svh"
  `include "tests/stash_targets.svh"
  `include "tests/stash_reset.svh"
  `include "tests/stash_random.svh"
  `include "tests/stash_corner.svh"
  `include "tests/race_tests.svh"
  `include "tests/race_random.svh"
  `include "tests/race_directed.svh"
  `include "tests/stash2.svh"
`endif
`ifndef HLY_TB_SKIP_DIRECTED
  `include "tests/wlast.svh"
  `include "tests/unc_order.svh"
  `include "tests/unc_dma_copy.svh"
  `include "tests/reset_traffic.svh"
  `include "tests/first_cycle.svh"
  `include "tests/maint_speed.svh"
  `include "tests/commit_clean.svh"
  `include "tests/rob_full.svh"
`endif
`ifndef HLY_TB_SKIP_MAINT
  `include "tests/target4.svh"
  `include "tests/partition_masks.svh"
  `include "tests/maint_ops.svh"
  `include "tests/maint_directed.svh"
  `include "tests/maint_cases.svh"
`endif

  // Later tests go last, so that the tests above keep their process seeds
`ifndef HLY_TB_SKIP_STASH
  `include "tests/stash_rec_wmark.svh"
`endif
`ifndef HLY_TB_SKIP_DIRECTED
  `include "tests/iso_latency.svh"
`endif

  // Bandwidth regulation tests use the stash and directed helpers
`ifndef HLY_TB_SKIP_STASH
`ifndef HLY_TB_SKIP_DIRECTED
  `include "tests/bw_tests.svh"
`endif
`endif

  // Tests of both stash ports
`ifndef HLY_TB_SKIP_STASH
  `include "tests/stash2_common.svh"
  `include "tests/stash2_target.svh"
  `include "tests/stash2_iso.svh"
  `include "tests/stash2_faults.svh"
  `include "tests/stash2_spill.svh"
  `include "tests/stash2_share.svh"
`endif

  // Stash share of a loaded slice
`ifndef HLY_TB_SKIP_STASH
`ifndef HLY_TB_SKIP_DIRECTED
  `include "tests/bw_share.svh"
`endif
`endif

  // Trigger capture contents
`ifndef HLY_TB_SKIP_STASH
  `include "tests/capture_content.svh"
`endif

  // Trigger capture registers, races and reset
`ifndef HLY_TB_SKIP_STASH
  `include "tests/capture_regs.svh"
`endif

  // Uncached WRAP writes ended by an early WLAST
`ifndef HLY_TB_SKIP_DIRECTED
  `include "tests/unc_wrap_wlast.svh"
`endif

  // Short resets, and returned fills at the MSHR cap
`ifndef HLY_TB_SKIP_DIRECTED
  `include "tests/reset_regs.svh"
  `include "tests/bw_cap_fills.svh"
`endif
`ifndef HLY_TB_SKIP_STASH
`ifndef HLY_TB_SKIP_DIRECTED
  `include "tests/reset_mid.svh"
  `include "tests/reset_sweep.svh"
`endif
`endif

endmodule
