// ============================================================================
// hly_mem_port_tb.sv : memory port unit testbench
// ============================================================================

module hly_mem_port_tb;
  import hly_pkg::*;
  import hly_mem_img_pkg::*;
  import hly_mem_order_pkg::*;

  localparam int unsigned SLICES = TEST_SLICES;
  localparam int unsigned SETS = TEST_SETS;
  localparam int unsigned SERVED = SLICES / MEM_PORTS;
  localparam int unsigned PORT = 0;
  localparam int unsigned SB = $clog2(SLICES);
  localparam int unsigned XB = $clog2(SETS);
  localparam int unsigned WBB_IDS = 1 << WBB_W;
  localparam longint unsigned WATCHDOG = 1_000_000;

  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;
  localparam logic [1:0] BURST_INCR = 2'd1;

  // Address regions: cached lines, error blocks, uncached streams
  localparam logic [PA_W-1:0] CACHED_BASE = 40'h12_0000_0000;
  localparam logic [PA_W-1:0] UNC_BASE = 40'h34_0000_0000;
  localparam int unsigned REGION_LINES = 1 << 14;

  // ==========================================================================
  // Clock, reset, watchdog
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  function automatic void fail(string what);
    errors++;
    $error("%s", what);
  endfunction

  // ==========================================================================
  // Design and memory
  // ==========================================================================

  logic         [     SERVED-1:0] rd_valid;
  logic         [     SERVED-1:0] rd_ready;
  hly_mem_rd_t  [     SERVED-1:0] rd_req;
  logic         [     SERVED-1:0] fill_valid;
  hly_fill_t    [     SERVED-1:0] fill;
  logic         [     SERVED-1:0] wr_valid;
  logic         [     SERVED-1:0] wr_ready;
  hly_mem_wr_t  [     SERVED-1:0] wr_req;
  logic         [     SERVED-1:0] ack_valid;
  hly_wr_ack_t  [     SERVED-1:0] ack;

  logic         [UNC_STREAMS-1:0] unc_valid;
  logic         [UNC_STREAMS-1:0] unc_ready;
  hly_unc_req_t [UNC_STREAMS-1:0] unc_req;
  logic         [UNC_STREAMS-1:0] unc_rsp_valid;
  hly_unc_rsp_t [UNC_STREAMS-1:0] unc_rsp;

  hly_cfg_t                       cfg;
  logic                           commit_pending = 1'b0;
  hly_bw_vec_t                    bw_vec;
  hly_bw_evt_t                    bw_evt;
  logic                           err_valid;
  hly_err_t                       err;

  logic                           awvalid;
  logic                           awready;
  logic         [   MEM_ID_W-1:0] awid;
  logic         [       PA_W-1:0] awaddr;
  logic         [            7:0] awlen;
  logic         [            2:0] awsize;
  logic         [            1:0] awburst;
  logic                           wvalid;
  logic                           wready;
  logic         [ MEM_DATA_W-1:0] wdata;
  logic         [ MEM_STRB_W-1:0] wstrb;
  logic                           wlast;
  logic                           bvalid;
  logic                           bready;
  logic         [   MEM_ID_W-1:0] bid;
  logic         [            1:0] bresp;
  logic                           arvalid;
  logic                           arready;
  logic         [   MEM_ID_W-1:0] arid;
  logic         [       PA_W-1:0] araddr;
  logic         [            7:0] arlen;
  logic         [            2:0] arsize;
  logic         [            1:0] arburst;
  logic                           rvalid;
  logic                           rready;
  logic         [   MEM_ID_W-1:0] rid;
  logic         [ MEM_DATA_W-1:0] rdata;
  logic         [            1:0] rresp;
  logic                           rlast;

  hly_mem_port #(
      .PORT_ID(PORT),
      .NS     (SERVED)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (mem_cfg(cfg)),
      .i_commit_pending(commit_pending),
      .i_rd_valid     (rd_valid),
      .i_rd           (rd_req),
      .o_rd_ready     (rd_ready),
      .o_fill_valid   (fill_valid),
      .o_fill         (fill),
      .i_wr_valid     (wr_valid),
      .i_wr           (wr_req),
      .o_wr_ready     (wr_ready),
      .o_wr_ack_valid (ack_valid),
      .o_wr_ack       (ack),
      .i_unc_valid    (unc_valid),
      .i_unc          (unc_req),
      .o_unc_ready    (unc_ready),
      .o_unc_rsp_valid(unc_rsp_valid),
      .o_unc_rsp      (unc_rsp),
      .o_bw_vec       (bw_vec),
      .o_bw_evt       (bw_evt),
      .o_awvalid      (awvalid),
      .i_awready      (awready),
      .o_awid         (awid),
      .o_awaddr       (awaddr),
      .o_awlen        (awlen),
      .o_awsize       (awsize),
      .o_awburst      (awburst),
      .o_wvalid       (wvalid),
      .i_wready       (wready),
      .o_wdata        (wdata),
      .o_wstrb        (wstrb),
      .o_wlast        (wlast),
      .i_bvalid       (bvalid),
      .o_bready       (bready),
      .i_bid          (bid),
      .i_bresp        (bresp),
      .o_arvalid      (arvalid),
      .i_arready      (arready),
      .o_arid         (arid),
      .o_araddr       (araddr),
      .o_arlen        (arlen),
      .o_arsize       (arsize),
      .o_arburst      (arburst),
      .i_rvalid       (rvalid),
      .o_rready       (rready),
      .i_rid          (rid),
      .i_rdata        (rdata),
      .i_rresp        (rresp),
      .i_rlast        (rlast),
      .o_err_valid    (err_valid),
      .o_err          (err)
  );

  // AW alone can be held while W runs. The hold starts only when the memory
  // has no AW on offer, so that an offer is never withdrawn.
  logic mem_awvalid;
  logic mem_awready;
  bit   aw_hold = 1'b0;
  logic aw_closed;

  assign mem_awvalid = awvalid && !aw_closed;
  assign awready     = mem_awready && !aw_closed;

  always @(posedge clk) begin
    if (!rst_n) aw_closed <= 1'b0;
    else aw_closed <= aw_hold && (aw_closed || !mem_awvalid || mem_awready);
  end

  hly_mem_bfm #(
      .ID_W   (MEM_ID_W),
      .DATA_W (MEM_DATA_W),
      .LATENCY(54),
      .PORT   (PORT)
  ) u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(mem_awvalid),
      .o_awready(mem_awready),
      .i_awid   (awid),
      .i_awaddr (awaddr),
      .i_awlen  (awlen),
      .i_awsize (awsize),
      .i_awburst(awburst),
      .i_wvalid (wvalid),
      .o_wready (wready),
      .i_wdata  (wdata),
      .i_wstrb  (wstrb),
      .i_wlast  (wlast),
      .o_bvalid (bvalid),
      .i_bready (bready),
      .o_bid    (bid),
      .o_bresp  (bresp),
      .i_arvalid(arvalid),
      .o_arready(arready),
      .i_arid   (arid),
      .i_araddr (araddr),
      .i_arlen  (arlen),
      .i_arsize (arsize),
      .i_arburst(arburst),
      .o_rvalid (rvalid),
      .i_rready (rready),
      .o_rid    (rid),
      .o_rdata  (rdata),
      .o_rresp  (rresp),
      .o_rlast  (rlast)
  );

  // ==========================================================================
  // Reference: memory image, error blocks and expectations
  // ==========================================================================

  logic [7:0] ref_image[logic [PA_W-1:0]];
  logic [1:0] rd_err_block[logic [PA_W-1:0]];
  logic [1:0] wr_err_block[logic [PA_W-1:0]];

  function automatic logic [7:0] ref_byte(logic [PA_W-1:0] addr);
    return ref_image.exists(addr) ? ref_image[addr] : mem_fill_byte(addr);
  endfunction

  function automatic logic [PA_W-1:0] block_of(logic [PA_W-1:0] addr);
    return {addr[PA_W-1:8], 8'd0};
  endfunction

  // Error responses are set on whole 256-byte blocks, so that a burst of
  // merged lines fails or passes as a whole.
  task automatic set_err_block(logic [PA_W-1:0] addr, bit is_read, logic [1:0] resp);
    logic [PA_W-1:0] block = block_of(addr);
    if (is_read) begin
      rd_err_block[block] = resp;
      u_mem.set_rd_err_range(block, block + 255, resp);
    end else begin
      wr_err_block[block] = resp;
      u_mem.set_wr_err_range(block, block + 255, resp);
    end
  endtask

  task automatic clear_err_blocks();
    rd_err_block.delete();
    wr_err_block.delete();
    u_mem.clear_err_ranges();
  endtask

  typedef struct {
    la_t             la;
    line_t           data;
    mask_t           mask;
    logic            err;
    part_t           part;
    bit              issued;
    longint unsigned when;
  } line_op_t;

  // Outstanding line operations per slice and ID, and by line address
  line_op_t fill_expect[SERVED][int];
  line_op_t ack_expect[SERVED][int];
  int fill_line_slice[la_t];
  int fill_line_id[la_t];
  int wb_line_slice[la_t];
  int wb_line_id[la_t];
  bit line_busy[la_t];

  typedef struct {
    hly_unc_req_t req;
    line_t        expect_data;
    logic [1:0]   expect_resp;
  } unc_op_t;

  unc_op_t unc_accepted[UNC_STREAMS][$];
  unc_op_t unc_issue[UNC_STREAMS][$];
  unc_op_t unc_answer[UNC_STREAMS][$];
  int unc_rd_outstanding[UNC_STREAMS];
  int unc_wr_outstanding[UNC_STREAMS];
  int unc_axi_id[UNC_STREAMS];
  bit unc_early[UNC_STREAMS];

  // Errors the port must log, and those it may log
  typedef struct {
    hly_err_cause_e       cause;
    logic [ERR_SRC_W-1:0] src;
    pa_t                  addr;
  } err_rec_t;

  err_rec_t err_required[$];
  err_rec_t err_allowed[$];
  err_rec_t err_seen[$];

  // ==========================================================================
  // Service order: requests as the arbiters see them
  // ==========================================================================

  localparam int unsigned SLOTS = 8;
  localparam int unsigned ORDER_DEPTH = 2;
  localparam int unsigned ORDER_LAG = 2;
  localparam int unsigned SETTLE_EXTRA = 32;
  localparam int unsigned QUIET_CYCLES = 8;
  localparam int unsigned ID_MARGIN = 4;

  order_ref wr_order = new("write", ORDER_DEPTH, ORDER_LAG);
  order_ref rd_order = new("read", ORDER_DEPTH, ORDER_LAG);

  int next_handle = 0;
  int wb_handle[la_t];
  longint wb_calm[int];
  bit wb_settled[int];
  int block_key[la_t];
  int block_alive[la_t];
  int fill_handle[la_t];
  int fill_wait[SERVED][$];
  int unc_handles[UNC_STREAMS][$];
  bit unc_handle_write[int];
  bit unc_shown[UNC_STREAMS];
  longint unc_rd_busy_at[UNC_STREAMS];
  longint unc_wr_busy_at[UNC_STREAMS];
  int wb_bursts_out = 0;
  int fill_lines_out = 0;

  // ==========================================================================
  // Slice and stream drivers
  // ==========================================================================

  hly_mem_rd_t rd_queue[SERVED][$];
  hly_mem_wr_t wr_queue[SERVED][$];
  hly_unc_req_t unc_queue[UNC_STREAMS][$];
  int unsigned free_mshr[SERVED][$];
  int unsigned free_wbb[SERVED][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid  <= '0;
      wr_valid  <= '0;
      unc_valid <= '0;
    end else begin
      for (int s = 0; s < SERVED; s++) begin
        bit keep;
        keep = rd_valid[s] && !rd_ready[s];
        if (rd_valid[s] && rd_ready[s]) begin
          void'(rd_queue[s].pop_front());
        end
        if (wr_valid[s] && wr_ready[s]) begin
          void'(wr_queue[s].pop_front());
        end
        rd_valid[s] <= keep || (rd_queue[s].size() != 0 && !bw_vec.rd_hold[rd_queue[s][0].part]);
        if (rd_queue[s].size() != 0) rd_req[s] <= rd_queue[s][0];
        wr_valid[s] <= wr_queue[s].size() != 0;
        if (wr_queue[s].size() != 0) wr_req[s] <= wr_queue[s][0];
      end
      for (int u = 0; u < UNC_STREAMS; u++) begin
        bit keep;
        keep = unc_valid[u] && !unc_ready[u];
        if (unc_valid[u] && unc_ready[u]) void'(unc_queue[u].pop_front());
        unc_valid[u] <= keep || (unc_queue[u].size() != 0 &&
            (unc_queue[u][0].write || !bw_vec.rd_hold[unc_queue[u][0].part]));
        if (unc_queue[u].size() != 0) unc_req[u] <= unc_queue[u][0];
      end
    end
  end

  // Valid stays with its payload until taken
  for (genvar s = 0; s < SERVED; s++) begin : g_slice_checks
    a_rd_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid[s] && !rd_ready[s] |=> rd_valid[s] && $stable(
        rd_req[s]
    ));
    a_wr_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid[s] && !wr_ready[s] |=> wr_valid[s] && $stable(
        wr_req[s]
    ));
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic int local_slice(la_t la);
    logic [7:0] slice;
    slice = slice_of(la, SB, XB);
    if (int'(slice) / SERVED != PORT) return -1;
    return int'(slice) % SERVED;
  endfunction

  // A random line served by this port, not busy, in the cached region
  function automatic la_t pick_line(int tries_left = 1000);
    la_t la;
    for (int tries = 0; tries < tries_left; tries++) begin
      la = la_t'(CACHED_BASE >> LINE_OFF_W) + la_t'($urandom_range(REGION_LINES - 1));
      if (local_slice(la) >= 0 && !line_busy.exists(la)) return la;
    end
    $fatal(1, "no free line found");
    return '0;
  endfunction

  function automatic line_t random_line();
    line_t data;
    for (int word = 0; word < LINE_W / 32; word++) data[32*word+:32] = $urandom;
    return data;
  endfunction

  function automatic mask_t random_mask();
    case ($urandom_range(
        3
    ))
      0: return '1;
      1: return {$urandom, $urandom};
      2: return mask_t'(64'hFF) << (8 * $urandom_range(7));
      default: return {$urandom, $urandom} & {$urandom, $urandom};
    endcase
  endfunction

  task automatic wait_mshr(int s);
    while (free_mshr[s].size() == 0) @(posedge clk);
  endtask

  task automatic wait_wbb(int s);
    while (free_wbb[s].size() == 0) @(posedge clk);
  endtask

  // Share of isochronous requests in random traffic, in percent
  int unsigned iso_rate = 0;

  function automatic bit random_iso();
    return $urandom_range(99) < iso_rate;
  endfunction

  // Fill request of line la from its slice
  task automatic send_fill(la_t la, bit iso = random_iso(), int part = -1);
    int s = local_slice(la);
    int unsigned id;
    line_op_t op;
    hly_mem_rd_t req;
    wait_mshr(s);
    id = free_mshr[s].pop_front();
    op.la = la;
    for (int lane = 0; lane < LINE_BYTES; lane++) begin
      op.data[8*lane+:8] = ref_byte({la, 6'(lane)});
    end
    op.mask = '1;
    op.err = rd_err_block.exists(block_of({la, 6'd0}));
    op.part = part_t'((part < 0) ? $urandom_range(PARTS - 1) : part);
    op.issued = 1'b0;
    op.when = cycle;
    if (op.err) begin
      err_allowed.push_back('{ERR_MEM_RD, ERR_SRC_W'(ERR_SRC_SLICE + PORT * SERVED + s), {la, 6'd0}
                            });
    end
    fill_expect[s][id] = op;
    fill_line_slice[la] = s;
    fill_line_id[la] = id;
    line_busy[la] = 1'b1;
    req.la = la;
    req.id = MSHR_W'(id);
    req.part = op.part;
    req.iso = iso;
    rd_queue[s].push_back(req);
  endtask

  // Write-back of line la with a byte mask; a failed write-back leaves memory unchanged
  task automatic send_wb(la_t la, mask_t mask, line_t data, bit iso = random_iso(), int part = -1);
    int s = local_slice(la);
    int unsigned id;
    line_op_t op;
    hly_mem_wr_t req;
    wait_wbb(s);
    id = free_wbb[s].pop_front();
    op.la = la;
    op.data = data;
    op.mask = mask;
    op.err = wr_err_block.exists(block_of({la, 6'd0}));
    op.part = part_t'((part < 0) ? $urandom_range(PARTS - 1) : part);
    op.issued = 1'b0;
    op.when = cycle;
    if (!op.err) begin
      for (int lane = 0; lane < LINE_BYTES; lane++) begin
        if (mask[lane]) ref_image[{la, 6'(lane)}] = data[8*lane+:8];
      end
    end else begin
      err_required.push_back('{ERR_MEM_WR, ERR_SRC_W'(ERR_SRC_SLICE + PORT * SERVED + s), {la, 6'd0}
                             });
    end
    ack_expect[s][id] = op;
    wb_line_slice[la] = s;
    wb_line_id[la] = id;
    line_busy[la] = 1'b1;
    req.la = la;
    req.id = WBB_W'(id);
    req.data = data;
    req.mask = mask;
    req.part = op.part;
    req.iso = iso;
    wr_queue[s].push_back(req);
  endtask

  // Byte span of beat n of a piece: [first, last] within the line
  function automatic void beat_span(hly_unc_req_t req, int n, output int first, output int last);
    int nbytes = 1 << req.size;
    int aligned = int'(req.addr[5:0]) & ~(nbytes - 1);
    first = (n == 0) ? int'(req.addr[5:0]) : aligned + n * nbytes;
    last  = aligned + n * nbytes + nbytes - 1;
  endfunction

  int unsigned unc_tag = 0;

  // One uncached piece on stream u, inside one 64-byte block
  task automatic send_unc(int u, bit write, logic [PA_W-1:0] addr, int size, int beats, mask_t strb,
                          line_t data, bit iso = random_iso(), int part = -1);
    unc_op_t op;
    int first;
    int last;
    op.req.write = write;
    op.req.addr = addr;
    op.req.size = 3'(size);
    op.req.len = 6'(beats - 1);
    op.req.tag = tag_t'(unc_tag++);
    op.req.data = data;
    op.req.strb = '0;
    op.req.part = part_t'((part < 0) ? $urandom_range(PARTS - 1) : part);
    op.req.iso = iso;
    op.expect_data = '0;
    op.expect_resp = RESP_OKAY;
    if (write && wr_err_block.exists(block_of(addr))) op.expect_resp = wr_err_block[block_of(addr)];
    if (!write && rd_err_block.exists(block_of(addr)))
      op.expect_resp = rd_err_block[block_of(addr)];
    for (int n = 0; n < beats; n++) begin
      beat_span(op.req, n, first, last);
      for (int lane = first; lane <= last; lane++) begin
        if (write && strb[lane]) begin
          op.req.strb[lane] = 1'b1;
          if (op.expect_resp == RESP_OKAY) begin
            ref_image[{addr[PA_W-1:6], 6'(lane)}] = data[8*lane+:8];
          end
        end
        if (!write) op.expect_data[8*lane+:8] = ref_byte({addr[PA_W-1:6], 6'(lane)});
      end
    end
    if (op.expect_resp != RESP_OKAY) begin
      err_allowed.push_back('{write ? ERR_MEM_WR : ERR_MEM_RD, ERR_SRC_W'(2 * PORT + u), addr});
    end
    unc_accepted[u].push_back(op);
    unc_queue[u].push_back(op.req);
  endtask

  // A random piece in stream u's own region
  task automatic send_random_unc(int u, bit write);
    logic [PA_W-1:0] block;
    logic [PA_W-1:0] addr;
    int size;
    int nbytes;
    int offset;
    int beats;
    block  = UNC_BASE + PA_W'(u) * 40'h100_0000 + PA_W'(64 * $urandom_range(255));
    size   = $urandom_range(5);
    nbytes = 1 << size;
    offset = nbytes * $urandom_range(64 / nbytes - 1);
    beats  = $urandom_range(1, (64 - offset) / nbytes);
    addr   = block + PA_W'(offset);
    if (size > 0 && $urandom_range(3) == 0) addr += PA_W'($urandom_range(nbytes - 1));
    // The first byte always has its strobe, because a line with every strobe low is never sent
    send_unc(u, write, addr, size, beats,
             {$urandom, $urandom} | {$urandom, $urandom} | (mask_t'(1) << addr[5:0]),
             random_line());
  endtask

  // ==========================================================================
  // Slice-side and stream-side checks
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < SERVED; s++) begin
        if (fill_valid[s]) check_fill(s, fill[s]);
        if (ack_valid[s]) check_ack(s, ack[s]);
      end
      for (int u = 0; u < UNC_STREAMS; u++) begin
        if (unc_rsp_valid[u]) check_unc_rsp(u, unc_rsp[u]);
      end
      if (err_valid) err_seen.push_back('{err.cause, err.src, err.addr});
    end
  end

  function automatic void check_fill(int s, hly_fill_t rsp);
    line_op_t op;
    int id = int'(rsp.id);
    if (!fill_expect[s].exists(id)) begin
      fail($sformatf("slice %0d: fill for MSHR %0d, which has no read outstanding", s, id));
      return;
    end
    op = fill_expect[s][id];
    if (!op.issued) fail($sformatf("slice %0d: fill of line 0x%0h before its AR", s, op.la));
    if (rsp.err !== op.err) begin
      fail($sformatf("slice %0d: fill of line 0x%0h err %b, expected %b", s, op.la, rsp.err, op.err
           ));
    end else if (!op.err && rsp.data !== op.data) begin
      fail($sformatf(
           "slice %0d: fill of line 0x%0h data differs\n  got      %h\n  expected %h",
           s,
           op.la,
           rsp.data,
           op.data
           ));
    end
    fill_expect[s].delete(id);
    fill_line_slice.delete(op.la);
    fill_line_id.delete(op.la);
    line_busy.delete(op.la);
    free_mshr[s].push_back(id);
  endfunction

  function automatic void check_ack(int s, hly_wr_ack_t rsp);
    line_op_t op;
    int id = int'(rsp.id);
    if (!ack_expect[s].exists(id)) begin
      fail($sformatf("slice %0d: ack for write-back %0d, which is not outstanding", s, id));
      return;
    end
    op = ack_expect[s][id];
    if (!op.issued) fail($sformatf("slice %0d: ack of line 0x%0h before its AW", s, op.la));
    if (rsp.err !== op.err) begin
      fail($sformatf("slice %0d: ack of line 0x%0h err %b, expected %b", s, op.la, rsp.err, op.err
           ));
    end
    ack_expect[s].delete(id);
    order_wb_retire(op.la);
    wb_line_slice.delete(op.la);
    wb_line_id.delete(op.la);
    line_busy.delete(op.la);
    free_wbb[s].push_back(id);
  endfunction

  function automatic void check_unc_rsp(int u, hly_unc_rsp_t rsp);
    unc_op_t op;
    int first;
    int last;
    if (unc_answer[u].size() == 0) begin
      fail($sformatf("stream %0d: response with nothing outstanding", u));
      return;
    end
    op = unc_answer[u].pop_front();
    if (rsp.write !== op.req.write || rsp.tag !== op.req.tag) begin
      fail($sformatf(
           "stream %0d: response write=%b tag %0d, expected write=%b tag %0d",
           u,
           rsp.write,
           rsp.tag,
           op.req.write,
           op.req.tag
           ));
      return;
    end
    if (rsp.resp !== op.expect_resp) begin
      fail($sformatf(
           "stream %0d: piece at 0x%0h answered %0d, expected %0d",
           u,
           op.req.addr,
           rsp.resp,
           op.expect_resp
           ));
    end
    if (op.req.write || op.expect_resp != RESP_OKAY) return;
    for (int n = 0; n <= int'(op.req.len); n++) begin
      beat_span(op.req, n, first, last);
      for (int lane = first; lane <= last; lane++) begin
        if (rsp.data[8*lane+:8] !== op.expect_data[8*lane+:8]) begin
          fail($sformatf(
               "stream %0d: read piece at 0x%0h byte %0d is 0x%02h, expected 0x%02h",
               u,
               op.req.addr,
               lane,
               rsp.data[8*lane+:8],
               op.expect_data[8*lane+:8]
               ));
          return;
        end
      end
    end
  endfunction

  // ==========================================================================
  // AXI monitor: every burst is matched to the requests it carries
  // ==========================================================================

  typedef struct {
    bit uncached;
    int stream;
    int slice[4];
    int id[4];
    int beats;
  } axi_txn_t;

  typedef struct {
    bit                    hole;
    logic [MEM_STRB_W-1:0] strb;
    logic [MEM_DATA_W-1:0] data;
    bit                    last;
    int                    part;
  } w_expect_t;

  // Lines charged to each partition: expected from the AXI traffic, and
  // given by the port's event output
  longint unsigned exp_rd_lines[PARTS];
  longint unsigned exp_wr_lines[PARTS];
  longint unsigned got_rd_lines[PARTS];
  longint unsigned got_wr_lines[PARTS];
  logic [PARTS-1:0] rd_evt_expect = '0;

  function automatic void charge_rd(part_t part);
    exp_rd_lines[part]++;
    rd_evt_expect[part] = 1'b1;
  endfunction

  axi_txn_t rd_inflight[int][$];
  axi_txn_t wr_inflight[int][$];
  w_expect_t w_expected[$];
  w_expect_t w_arrived[$];
  int unsigned aw_bursts = 0;
  string aw_log[$];
  int unsigned aw_beats_total = 0;
  int unsigned ar_bursts = 0;
  int unsigned ar_max_in_flight = 0;
  int unsigned aw_max_in_flight = 0;
  int unsigned rd_in_flight = 0;
  int unsigned wr_in_flight = 0;

  function automatic bit unc_matches(unc_op_t op, bit write, logic [PA_W-1:0] addr, logic [7:0] len,
                                     logic [2:0] size, logic [1:0] burst);
    return op.req.write == write && op.req.addr == addr && 8'(op.req.len) == len &&
        op.req.size == size && burst == BURST_INCR;
  endfunction

  // The next piece of stream u on AXI is the oldest taken piece not yet
  // issued, or else the piece still offered, which the port may issue before
  // it takes it.
  function automatic bit unc_next(int u, bit write, output unc_op_t op);
    if (unc_issue[u].size() != 0) begin
      op = unc_issue[u][0];
      if (!unc_matches(
              op,
              write,
              write ? awaddr : araddr,
              write ? awlen : arlen,
              write ? awsize : arsize,
              write ? awburst : arburst
          ))
        return 1'b0;
      void'(unc_issue[u].pop_front());
      return 1'b1;
    end
    if (unc_valid[u] && !unc_early[u] && unc_accepted[u].size() != 0) begin
      op = unc_accepted[u][0];
      if (!unc_matches(
              op,
              write,
              write ? awaddr : araddr,
              write ? awlen : arlen,
              write ? awsize : arsize,
              write ? awburst : arburst
          ))
        return 1'b0;
      unc_early[u] = 1'b1;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void note_unc_id(int u, int id);
    if (unc_axi_id[u] < 0) unc_axi_id[u] = id;
    else if (unc_axi_id[u] != id) begin
      fail($sformatf("stream %0d: ID %0d, earlier pieces used %0d", u, id, unc_axi_id[u]));
    end
    for (int other = 0; other < UNC_STREAMS; other++) begin
      if (other != u && unc_axi_id[other] == id) begin
        fail($sformatf("streams %0d and %0d share ID %0d", u, other, id));
      end
    end
  endfunction

  function automatic void on_ar();
    axi_txn_t txn;
    la_t la;
    int s;
    int id;
    unc_op_t op;
    txn.uncached = 1'b0;
    txn.beats = int'(arlen) + 1;
    for (int u = 0; u < UNC_STREAMS; u++) begin
      if (unc_next(u, 1'b0, op)) begin
        if (unc_wr_outstanding[u] != 0) begin
          fail($sformatf(
               "stream %0d: read at 0x%0h issued while %0d earlier writes wait for B",
               u,
               araddr,
               unc_wr_outstanding[u]
               ));
        end
        note_unc_id(u, int'(arid));
        order_piece_issue(u, 1'b0);
        unc_rd_outstanding[u]++;
        charge_rd(op.req.part);
        txn.uncached = 1'b1;
        txn.stream   = u;
        rd_inflight[int'(arid)].push_back(txn);
        return;
      end
    end
    if (arsize != 3'd6 || arburst != BURST_INCR || araddr[5:0] != 0 ||
        int'(araddr[7:6]) + int'(arlen) > 3) begin
      fail($sformatf(
           "AR 0x%0h len %0d size %0d burst %0d is no fill burst and no next piece",
           araddr,
           arlen,
           arsize,
           arburst
           ));
      return;
    end
    order_fill_issue();
    for (int beat = 0; beat <= int'(arlen); beat++) begin
      la = la_t'(araddr >> LINE_OFF_W) + la_t'(beat);
      if (!fill_line_slice.exists(la)) begin
        fail($sformatf("AR beat %0d reads line 0x%0h, which no slice asked for", beat, la));
        continue;
      end
      s  = fill_line_slice[la];
      id = fill_line_id[la];
      if (fill_expect[s][id].issued) fail($sformatf("line 0x%0h read twice", la));
      fill_expect[s][id].issued = 1'b1;
      charge_rd(fill_expect[s][id].part);
    end
    ar_bursts++;
    rd_inflight[int'(arid)].push_back(txn);
  endfunction

  function automatic void on_aw();
    axi_txn_t txn;
    w_expect_t beat;
    la_t la;
    int s;
    int id;
    int first;
    int last;
    unc_op_t op;
    txn.uncached = 1'b0;
    txn.beats = int'(awlen) + 1;
    for (int u = 0; u < UNC_STREAMS; u++) begin
      if (unc_next(u, 1'b1, op)) begin
        if (unc_rd_outstanding[u] != 0) begin
          fail($sformatf(
               "stream %0d: write at 0x%0h issued while %0d earlier reads wait for data",
               u,
               awaddr,
               unc_rd_outstanding[u]
               ));
        end
        for (int n = 0; n < txn.beats; n++) begin
          beat_span(op.req, n, first, last);
          beat.hole = 1'b0;
          beat.strb = '0;
          for (int lane = first; lane <= last; lane++) beat.strb[lane] = op.req.strb[lane];
          beat.data = op.req.data;
          beat.last = (n == txn.beats - 1);
          beat.part = -1;
          w_expected.push_back(beat);
        end
        exp_wr_lines[op.req.part]++;
        order_piece_issue(u, 1'b1);
        note_unc_id(u, int'(awid));
        unc_wr_outstanding[u]++;
        txn.uncached = 1'b1;
        txn.stream   = u;
        wr_inflight[int'(awid)].push_back(txn);
        return;
      end
    end
    if (awsize != 3'd6 || awburst != BURST_INCR || awaddr[5:0] != 0 ||
        int'(awaddr[7:6]) + int'(awlen) > 3) begin
      fail($sformatf(
           "AW 0x%0h len %0d size %0d burst %0d is no write-back burst and no next piece",
           awaddr,
           awlen,
           awsize,
           awburst
           ));
      for (int u = 0; u < UNC_STREAMS; u++) begin
        if (unc_issue[u].size() != 0) begin
          $display("  stream %0d next piece: write=%b 0x%0h len %0d size %0d", u,
                   unc_issue[u][0].req.write, unc_issue[u][0].req.addr, unc_issue[u][0].req.len,
                   unc_issue[u][0].req.size);
        end else $display("  stream %0d: no piece waiting", u);
      end
      return;
    end
    order_wb_issue();
    for (int n = 0; n <= int'(awlen); n++) begin
      la = la_t'(awaddr >> LINE_OFF_W) + la_t'(n);
      beat.hole = 1'b1;
      beat.strb = '0;
      beat.data = '0;
      beat.last = (n == int'(awlen));
      beat.part = -1;
      if (wb_line_slice.exists(la)) begin
        s  = wb_line_slice[la];
        id = wb_line_id[la];
        if (ack_expect[s][id].issued) begin
          fail($sformatf("line 0x%0h written twice", la));
        end else begin
          ack_expect[s][id].issued = 1'b1;
          beat.hole = 1'b0;
          beat.strb = ack_expect[s][id].mask;
          beat.data = ack_expect[s][id].data;
          beat.part = int'(ack_expect[s][id].part);
        end
      end
      w_expected.push_back(beat);
    end
    aw_bursts++;
    aw_beats_total += txn.beats;
    aw_log.push_back($sformatf("cycle %0d: AW 0x%0h len %0d", cycle, awaddr, awlen));
    if (aw_log.size() > 16) void'(aw_log.pop_front());
    wr_inflight[int'(awid)].push_back(txn);
  endfunction

  function automatic void match_w();
    w_expect_t expected;
    w_expect_t seen;
    while (w_expected.size() != 0 && w_arrived.size() != 0) begin
      expected = w_expected.pop_front();
      seen = w_arrived.pop_front();
      if (expected.part >= 0) exp_wr_lines[expected.part]++;
      if (seen.last !== expected.last)
        fail($sformatf("WLAST %b, expected %b", seen.last, expected.last));
      if (seen.strb !== expected.strb) begin
        fail($sformatf(
             "WSTRB %h, expected %h%s",
             seen.strb,
             expected.strb,
             expected.hole ? " (beat of no pending write-back)" : ""
             ));
      end
      for (int lane = 0; lane < MEM_STRB_W; lane++) begin
        if (expected.strb[lane] && seen.data[8*lane+:8] !== expected.data[8*lane+:8]) begin
          fail($sformatf(
               "WDATA lane %0d is 0x%02h, expected 0x%02h",
               lane,
               seen.data[8*lane+:8],
               expected.data[8*lane+:8]
               ));
          break;
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    axi_txn_t txn;
    if (!rst_n) begin
      rd_inflight.delete();
      wr_inflight.delete();
      w_expected.delete();
      w_arrived.delete();
      rd_evt_expect = '0;
    end else begin
      // Read charges one cycle after their AR
      for (int p = 0; p < PARTS; p++) begin
        got_rd_lines[p] += longint'(bw_evt.rd[p]);
        got_wr_lines[p] += longint'(bw_evt.wr[p]);
      end
      if (bw_evt.rd !== rd_evt_expect) begin
        fail($sformatf("read charges %b, expected %b after the last AR", bw_evt.rd, rd_evt_expect));
      end
      rd_evt_expect = '0;
      order_step();

      // A piece may reach AXI in the cycle it is taken, so take it first
      for (int u = 0; u < UNC_STREAMS; u++) begin
        if (unc_valid[u] && unc_ready[u]) begin
          unc_shown[u] = 1'b0;
          if (!unc_early[u]) unc_issue[u].push_back(unc_accepted[u][0]);
          unc_early[u] = 1'b0;
          unc_answer[u].push_back(unc_accepted[u].pop_front());
        end
      end
      if (arvalid && arready) begin
        on_ar();
        rd_in_flight++;
      end
      if (awvalid && awready) begin
        on_aw();
        wr_in_flight++;
      end
      if (wvalid && wready) w_arrived.push_back('{1'b0, wstrb, wdata, wlast, -1});
      match_w();
      if (rvalid && rready && rlast) begin
        if (rd_inflight.exists(int'(rid)) && rd_inflight[int'(rid)].size() != 0) begin
          txn = rd_inflight[int'(rid)].pop_front();
          if (txn.uncached) unc_rd_outstanding[txn.stream]--;
          else fill_lines_out -= txn.beats;
        end
        rd_in_flight--;
      end
      if (bvalid && bready) begin
        if (wr_inflight.exists(int'(bid)) && wr_inflight[int'(bid)].size() != 0) begin
          txn = wr_inflight[int'(bid)].pop_front();
          if (txn.uncached) unc_wr_outstanding[txn.stream]--;
          else wb_bursts_out--;
        end
        wr_in_flight--;
      end
      if (rd_in_flight > ar_max_in_flight) ar_max_in_flight = rd_in_flight;
      if (wr_in_flight > aw_max_in_flight) aw_max_in_flight = wr_in_flight;
    end
  end

  // ==========================================================================
  // Phases
  // ==========================================================================

  // W inside a burst: a cycle with WREADY high and no beat is a bubble. Slot
  // lines are read from a register file ahead of their beat, so none may occur.
  bit          w_in_burst = 1'b0;
  int unsigned w_bubbles = 0;
  int unsigned w_ready_cycles = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (w_in_burst && wready) begin
        w_ready_cycles++;
        if (!wvalid) begin
          w_bubbles++;
          if (w_bubbles <= 4) fail($sformatf("W bubble inside a burst at cycle %0d", cycle));
        end
      end
      if (wvalid && wready) w_in_burst = !wlast;
    end
  end

  task automatic wait_drained(int limit = 200_000);
    int waited = 0;
    bit busy;
    do begin
      @(posedge clk);
      waited++;
      busy = 1'b0;
      for (int s = 0; s < SERVED; s++) begin
        if (rd_queue[s].size() + wr_queue[s].size() + fill_expect[s].size() +
            ack_expect[s].size() != 0)
          busy = 1'b1;
      end
      for (int u = 0; u < UNC_STREAMS; u++) begin
        if (unc_queue[u].size() + unc_answer[u].size() != 0) busy = 1'b1;
      end
      if (waited > limit) begin
        fail("requests still outstanding after the drain limit");
        for (int s = 0; s < SERVED; s++) begin
          $display("  slice %0d: %0d fills, %0d acks outstanding", s, fill_expect[s].size(),
                   ack_expect[s].size());
        end
        for (int u = 0; u < UNC_STREAMS; u++) begin
          $display("  stream %0d: %0d responses outstanding", u, unc_answer[u].size());
        end
        return;
      end
    end while (busy);
    repeat (8) @(posedge clk);
  endtask

  task automatic phase_basic();
    la_t la;
    for (int i = 0; i < 16; i++) begin
      la = pick_line();
      send_fill(la);
    end
    wait_drained();
    for (int i = 0; i < 16; i++) begin
      la = pick_line();
      send_wb(la, random_mask(), random_line());
    end
    wait_drained();
    $display("basic: done at cycle %0d", cycle);
  endtask

  // The lines of one 256-byte block, each from its own slice
  function automatic bit block_lines(la_t block, output la_t lines[4]);
    for (int k = 0; k < 4; k++) begin
      lines[k] = block + la_t'(k);
      if (local_slice(lines[k]) < 0 || line_busy.exists(lines[k])) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic la_t pick_block(output la_t lines[4]);
    la_t block;
    for (int tries = 0; tries < 1000; tries++) begin
      block = la_t'(CACHED_BASE >> LINE_OFF_W) + la_t'(4 * $urandom_range(REGION_LINES / 4 - 1));
      if (block_lines(block, lines)) return block;
    end
    $fatal(1, "no free block found");
    return '0;
  endfunction

  // Write-backs of lines of one block offered together merge into one burst
  task automatic phase_coalesce();
    la_t lines[4];
    int unsigned bursts_before;
    for (int round = 0; round < 8; round++) begin
      void'(pick_block(lines));
      bursts_before = aw_bursts;
      for (int k = 0; k < 4; k++) begin
        send_wb(lines[k], (round < 4) ? '1 : random_mask(), random_line());
      end
      wait_drained();
      if (aw_bursts - bursts_before != 1) begin
        fail($sformatf(
             "full block %0d (%s masks) went out as %0d bursts, expected 1",
             round,
             (round < 4) ? "full" : "partial",
             aw_bursts - bursts_before
             ));
        for (int k = aw_log.size() - (aw_bursts - bursts_before); k < aw_log.size(); k++) begin
          $display("  %s", aw_log[k]);
        end
      end
    end
    for (int round = 0; round < 8; round++) begin
      void'(pick_block(lines));
      bursts_before = aw_bursts;
      send_wb(lines[1+round%2], random_mask(), random_line());
      send_wb(lines[2+round%2], random_mask(), random_line());
      wait_drained();
      if (aw_bursts - bursts_before != 1) begin
        fail($sformatf(
             "two adjacent lines went out as %0d bursts, expected 1", aw_bursts - bursts_before));
      end
    end
    $display("coalesce: done at cycle %0d", cycle);
  endtask

  // Full blocks back to back with memory always ready, so W runs at a beat a
  // cycle through each burst
  task automatic phase_wrate();
    localparam int unsigned BLOCKS = 48;
    la_t lines[4];
    int unsigned beats_before;
    int unsigned ready_before;
    longint unsigned start;
    longint unsigned first_w;
    longint unsigned last_w;
    bit seen;
    u_mem.set_ready_rate(100);
    beats_before = aw_beats_total;
    ready_before = w_ready_cycles;
    start = cycle;
    seen = 1'b0;
    fork
      begin
        for (int i = 0; i < BLOCKS; i++) begin
          void'(pick_block(lines));
          for (int k = 0; k < 4; k++) send_wb(lines[k], '1, random_line());
        end
      end
      begin
        forever begin
          @(posedge clk);
          if (wvalid && wready) begin
            if (!seen) first_w = cycle;
            seen   = 1'b1;
            last_w = cycle;
          end
        end
      end
    join_any
    wait_drained();
    disable fork;
    if (aw_beats_total - beats_before != 4 * BLOCKS) begin
      fail($sformatf("wrate: %0d W beats, expected %0d", aw_beats_total - beats_before, 4 * BLOCKS
           ));
    end
    if (w_ready_cycles - ready_before < 3 * BLOCKS) begin
      fail($sformatf("wrate: only %0d cycles inside bursts", w_ready_cycles - ready_before));
    end
    $display("wrate: %0d beats in %0d cycles from the first W beat, %0d bubbles in all",
             aw_beats_total - beats_before, last_w - first_w + 1, w_bubbles);
    $display("wrate: done at cycle %0d", cycle);
  endtask

  function automatic int line_of_slice(la_t lines[4], int s);
    for (int k = 0; k < 4; k++) begin
      if (local_slice(lines[k]) == s) return k;
    end
    $fatal(1, "block without a line of slice %0d", s);
    return 0;
  endfunction

  // Every fill ID and write ID in use while memory holds its responses
  task automatic phase_pools();
    la_t lines [4];
    la_t block;
    u_mem.set_rd_hold(1'b1);
    for (int i = 0; i < SERVED * MSHRS; i++) begin
      block = pick_block(lines);
      send_fill(lines[line_of_slice(lines, i%SERVED)]);
    end
    repeat (2000) @(posedge clk);
    if (u_mem.get_rd_outstanding() != MEM_FILL_IDS) begin
      fail($sformatf(
           "%0d fill reads in flight with %0d requested, expected %0d",
           u_mem.get_rd_outstanding(),
           SERVED * MSHRS,
           MEM_FILL_IDS
           ));
    end
    u_mem.set_rd_hold(1'b0);
    wait_drained();

    u_mem.set_wr_hold(1'b1);
    for (int i = 0; i < SERVED * WBB_IDS; i++) begin
      block = pick_block(lines);
      send_wb(lines[line_of_slice(lines, i%SERVED)], random_mask(), random_line());
    end
    repeat (2000) @(posedge clk);
    if (u_mem.get_wr_outstanding() != MEM_WR_IDS) begin
      fail($sformatf(
           "%0d write-backs in flight with %0d offered, expected %0d",
           u_mem.get_wr_outstanding(),
           SERVED * WBB_IDS,
           MEM_WR_IDS
           ));
    end
    u_mem.set_wr_hold(1'b0);
    wait_drained();
    $display("pools: done at cycle %0d", cycle);
  endtask

  // Failed fills and write-backs
  task automatic phase_errors();
    la_t lines [4];
    la_t block;
    for (int i = 0; i < 8; i++) begin
      block = pick_block(lines);
      set_err_block({block, 6'd0}, 1'b1, (i % 2 == 0) ? RESP_SLVERR : RESP_DECERR);
      send_fill(lines[$urandom_range(3)]);
      block = pick_block(lines);
      set_err_block({block, 6'd0}, 1'b0, (i % 2 == 0) ? RESP_SLVERR : RESP_DECERR);
      send_wb(lines[$urandom_range(3)], random_mask(), random_line());
    end
    wait_drained();

    // A failed burst of several lines logs every line
    for (int i = 0; i < 2; i++) begin
      block = pick_block(lines);
      set_err_block({block, 6'd0}, 1'b0, RESP_SLVERR);
      for (int k = 0; k < 4; k++) send_wb(lines[k], '1, random_line());
      wait_drained();
    end
    clear_err_blocks();
    $display("errors: done at cycle %0d", cycle);
  endtask

  // Uncached pieces: sizes, strobes, stream order and errors
  task automatic phase_uncached();
    logic [PA_W-1:0] addr;
    for (int u = 0; u < UNC_STREAMS; u++) begin
      // Write then read of the same bytes, the read must see the write
      addr = UNC_BASE + PA_W'(u) * 40'h100_0000 + 40'h40;
      send_unc(u, 1'b1, addr, 5, 2, '1, random_line());
      send_unc(u, 1'b0, addr, 5, 2, '0, '0);
      send_unc(u, 1'b1, addr + 3, 0, 1, '1, random_line());
      send_unc(u, 1'b0, addr, 2, 4, '0, '0);
      send_unc(u, 1'b1, addr + 8, 3, 3, {8'h0F, 8'hF0, 8'h3C, 8'h00, 8'hFF, 8'h00, 8'h00, 8'h00},
               random_line());
      send_unc(u, 1'b0, addr, 5, 2, '0, '0);
    end
    wait_drained();
    for (int i = 0; i < 200; i++)
      send_random_unc($urandom_range(UNC_STREAMS - 1), $urandom_range(1));
    wait_drained();

    // Failed pieces
    if (mem_errors) begin
      set_err_block(UNC_BASE + 40'h1000, 1'b1, RESP_SLVERR);
      set_err_block(UNC_BASE + 40'h1100, 1'b0, RESP_DECERR);
      send_unc(0, 1'b0, UNC_BASE + 40'h1000, 5, 2, '0, '0);
      send_unc(0, 1'b1, UNC_BASE + 40'h1100, 4, 2, '1, random_line());
      send_unc(0, 1'b0, UNC_BASE + 40'h1100, 4, 2, '0, '0);
      wait_drained();
      clear_err_blocks();
    end
    $display("uncached: done at cycle %0d", cycle);
  endtask

  // Everything at once under memory backpressure and reordering
  task automatic phase_random(int count);
    la_t la;
    la_t lines[4];
    u_mem.set_ready_rate(70);
    u_mem.set_latency_jitter(40);
    iso_rate = 20;
    for (int i = 0; i < 6 && mem_errors; i++) begin
      void'(pick_block(lines));
      set_err_block({lines[0], 6'd0}, i % 2 == 0, RESP_SLVERR);
    end
    fork
      begin
        for (int i = 0; i < count; i++) begin
          la = pick_line();
          case ($urandom_range(
              3
          ))
            0, 1: send_fill(la);
            2: send_wb(la, random_mask(), random_line());
            default: begin
              la = la & ~la_t'(3);
              if (block_lines(la, lines)) begin
                for (int k = 0; k < 4; k++) begin
                  if ($urandom_range(3) != 0) send_wb(lines[k], random_mask(), random_line());
                end
              end
            end
          endcase
          if ($urandom_range(3) == 0) @(posedge clk);
        end
      end
      begin
        for (int i = 0; i < count / 4; i++) begin
          send_random_unc($urandom_range(UNC_STREAMS - 1), $urandom_range(1));
          if ($urandom_range(1) == 0) @(posedge clk);
        end
      end
    join
    wait_drained();
    u_mem.set_ready_rate(100);
    u_mem.set_latency_jitter(0);
    iso_rate = 0;
    clear_err_blocks();
    $display("random: done at cycle %0d", cycle);
  endtask

  // Uncached write errors while failed fills keep the error output busy every
  // cycle: the log must hold every error once, none lost or repeated
  task automatic phase_storm();
    localparam int unsigned BLOCKS = 64;
    localparam int unsigned UNC_WRITES = 12;
    localparam logic [PA_W-1:0] UNC_ERR_BASE = UNC_BASE + 40'h2000;
    la_t lines       [4];
    la_t fill_lines  [$];
    int  seen_before;
    int  expected;
    // Lines are marked busy as they are picked, so that no block is picked twice
    for (int i = 0; i < BLOCKS; i++) begin
      void'(pick_block(lines));
      set_err_block({lines[0], 6'd0}, 1'b1, RESP_SLVERR);
      for (int k = 0; k < 4; k++) begin
        fill_lines.push_back(lines[k]);
        line_busy[lines[k]] = 1'b1;
      end
    end
    for (int u = 0; u < UNC_STREAMS; u++) begin
      for (int block = 0; block < UNC_WRITES / 4; block++) begin
        set_err_block(UNC_ERR_BASE + PA_W'(u) * 40'h100_0000 + PA_W'(256 * block), 1'b0,
                      RESP_SLVERR);
      end
    end
    seen_before = err_seen.size();
    expected = fill_lines.size() + UNC_WRITES;

    fork
      begin
        foreach (fill_lines[i]) send_fill(fill_lines[i]);
      end
      begin
        repeat (80) @(posedge clk);
        for (int i = 0; i < UNC_WRITES; i++) begin
          int u = i % UNC_STREAMS;
          logic [PA_W-1:0] addr = UNC_ERR_BASE + PA_W'(u) * 40'h100_0000 + PA_W'(64 * i);
          send_unc(u, 1'b1, addr, 5, 2, '1, random_line());
          err_required.push_back('{ERR_MEM_WR, ERR_SRC_W'(2 * PORT + u), addr});
        end
      end
    join
    wait_drained();

    if (err_seen.size() - seen_before != expected) begin
      fail($sformatf(
           "storm: %0d errors logged, expected %0d", err_seen.size() - seen_before, expected));
    end
    clear_err_blocks();
    $display("storm: done at cycle %0d", cycle);
  endtask

  // A random line of slice s
  function automatic la_t pick_line_of(int s);
    la_t la;
    for (int tries = 0; tries < 10000; tries++) begin
      la = pick_line();
      if (local_slice(la) == s) return la;
    end
    $fatal(1, "no free line of slice %0d found", s);
    return '0;
  endfunction

  // Read takes while an isochronous read waits: the first must be that read
  bit          iso_watch = 1'b0;
  int unsigned iso_taken = 0;

  always @(posedge clk) begin
    if (rst_n && iso_watch) begin
      for (int s = 0; s < SERVED; s++) begin
        if (rd_valid[s] && rd_ready[s]) begin
          if (rd_req[s].iso) begin
            iso_watch = 1'b0;
            iso_taken++;
          end else begin
            fail($sformatf(
                 "iso: normal read of slice %0d taken while an isochronous read waits", s));
          end
        end
      end
      for (int u = 0; u < UNC_STREAMS; u++) begin
        if (unc_valid[u] && unc_ready[u] && !unc_req[u].write) begin
          if (unc_req[u].iso) begin
            iso_watch = 1'b0;
            iso_taken++;
          end else begin
            fail($sformatf(
                 "iso: normal read of stream %0d taken while an isochronous read waits", u));
          end
        end
      end
    end
  end

  // Reads of every other slice and stream wait while ARREADY is low. An
  // isochronous read comes last, from a slice in the first rounds and from a
  // stream in the others, and must be taken before all of them.
  task automatic phase_iso();
    int iso_slice;
    int iso_stream;
    int waiting;
    for (int round = 0; round < SERVED + UNC_STREAMS; round++) begin
      iso_slice  = (round < SERVED) ? round : -1;
      iso_stream = (round < SERVED) ? -1 : round - SERVED;
      u_mem.set_ready_rate(0);
      repeat (4) @(posedge clk);
      for (int k = 0; k < 2; k++) begin
        for (int s = 0; s < SERVED; s++) begin
          if (s != iso_slice) send_fill(pick_line_of(s), 1'b0);
        end
        for (int u = 0; u < UNC_STREAMS; u++) begin
          if (u != iso_stream) begin
            send_unc(u, 1'b0, UNC_BASE + PA_W'(u) * 40'h100_0000 + PA_W'(64 * k), 5, 2, '0, '0,
                     1'b0);
          end
        end
      end
      repeat (20) @(posedge clk);
      waiting = 0;
      for (int s = 0; s < SERVED; s++) waiting += int'(rd_valid[s]);
      for (int u = 0; u < UNC_STREAMS; u++) waiting += int'(unc_valid[u]);
      if (waiting < SERVED + UNC_STREAMS - 1) begin
        fail($sformatf("iso: round %0d has only %0d normal reads waiting", round, waiting));
      end
      iso_watch = 1'b1;
      if (iso_slice >= 0) begin
        send_fill(pick_line_of(iso_slice), 1'b1);
      end else begin
        send_unc(iso_stream, 1'b0, UNC_BASE + PA_W'(iso_stream) * 40'h100_0000 + 40'h800, 5, 2, '0,
                 '0, 1'b1);
      end
      repeat (4) @(posedge clk);
      u_mem.set_ready_rate(100);
      wait_drained();
      if (iso_watch) fail($sformatf("iso: round %0d, the isochronous read was never taken", round));
      iso_watch = 1'b0;
    end
    if (iso_taken != SERVED + UNC_STREAMS) begin
      fail($sformatf("iso: %0d isochronous reads taken, expected %0d", iso_taken,
                     SERVED + UNC_STREAMS));
    end
    $display("iso: done at cycle %0d", cycle);
  endtask

  // ==========================================================================
  // Regulator model
  // ==========================================================================

  localparam longint LINE_UNITS = longint'(1) << BW_FRAC_W;

  longint         model_rd        [PARTS];
  longint         model_wr        [PARTS];
  longint         lowest_rd       [PARTS];
  hly_bw_vec_t    model_vec = '0;
  int unsigned    vec_mismatches = 0;
  bit [PARTS-1:0] overshoot_watch = '0;

  function automatic longint bucket_step(longint count, int rate, int burst, int lines);
    longint top = longint'(burst) * LINE_UNITS;
    longint bottom = -(longint'(burst) + longint'(BW_OVERSHOOT)) * LINE_UNITS;
    count += longint'(rate);
    if (count > top) count = top;
    count -= longint'(lines) * LINE_UNITS;
    if (count < bottom) count = bottom;
    return count;
  endfunction

  // The buckets take the port's own charges, which the AXI monitor checks
  always @(posedge clk) begin
    hly_bw_vec_t  next_vec;
    hly_bw_mode_e mode;
    bit           rd_over;
    bit           wr_over;
    if (!rst_n) begin
      for (int p = 0; p < PARTS; p++) begin
        model_rd[p]  = 0;
        model_wr[p]  = 0;
        lowest_rd[p] = 0;
      end
      model_vec = '0;
    end else begin
      if (bw_vec !== model_vec) begin
        vec_mismatches++;
        if (vec_mismatches <= 4) begin
          fail($sformatf(
               "cycle %0d: rd_hold %b rd_low %b wr_low %b, expected %b %b %b",
               cycle,
               bw_vec.rd_hold,
               bw_vec.rd_low,
               bw_vec.wr_low,
               model_vec.rd_hold,
               model_vec.rd_low,
               model_vec.wr_low
               ));
        end
      end
      for (int p = 0; p < PARTS; p++) begin
        mode    = cfg.bw[p].mode;
        rd_over = (model_rd[p] <= 0);
        wr_over = (model_wr[p] <= 0);
        next_vec.rd_hold[p] = (mode == BW_HARD) && rd_over && !commit_pending;
        next_vec.rd_low[p] = rd_over && (mode == BW_SOFT || (mode == BW_HARD && commit_pending));
        next_vec.wr_low[p] = wr_over && (mode == BW_SOFT || mode == BW_HARD);
        model_rd[p] = bucket_step(model_rd[p], int'(cfg.bw[p].rate), int'(cfg.bw[p].burst),
                                  int'(bw_evt.rd[p]));
        model_wr[p] = bucket_step(model_wr[p], int'(cfg.bw[p].rate), int'(cfg.bw[p].burst),
                                  int'(bw_evt.wr[p]));
        if (overshoot_watch[p] && model_rd[p] < lowest_rd[p]) lowest_rd[p] = model_rd[p];
        if (overshoot_watch[p] && model_rd[p] < -longint'(BW_OVERSHOOT) * LINE_UNITS) begin
          fail($sformatf(
               "partition %0d: read count %0d/4096 lines, below the overshoot bound",
               p,
               model_rd[p]
               ));
        end
      end
      model_vec = next_vec;
    end
  end

  function automatic void check_charges();
    for (int p = 0; p < PARTS; p++) begin
      if (got_rd_lines[p] != exp_rd_lines[p] || got_wr_lines[p] != exp_wr_lines[p]) begin
        fail($sformatf(
             "partition %0d charged %0d read and %0d write lines, expected %0d and %0d",
             p,
             got_rd_lines[p],
             got_wr_lines[p],
             exp_rd_lines[p],
             exp_wr_lines[p]
             ));
      end
    end
  endfunction

  // Settings change in the cycle after the call, for the port and the model alike
  task automatic set_bw(int p, hly_bw_mode_e mode, int rate, int burst);
    hly_bw_cfg_t bw;
    bw.mode  = mode;
    bw.rate  = BW_RATE_W'(rate);
    bw.burst = BW_BURST_W'(burst);
    cfg.bw[p] <= bw;
  endtask

  // Read takes while over-budget reads wait beside normal ones
  bit rank_watch = 1'b0;
  int unsigned rank_low_taken = 0;

  always @(posedge clk) begin
    bit normal_waiting;
    if (rst_n && rank_watch) begin
      normal_waiting = 1'b0;
      for (int s = 0; s < SERVED; s++) begin
        if (rd_valid[s] && !bw_vec.rd_low[rd_req[s].part]) normal_waiting = 1'b1;
      end
      for (int u = 0; u < UNC_STREAMS; u++) begin
        if (unc_valid[u] && !unc_req[u].write && !bw_vec.rd_low[unc_req[u].part])
          normal_waiting = 1'b1;
      end
      for (int s = 0; s < SERVED; s++) begin
        if (rd_valid[s] && rd_ready[s] && bw_vec.rd_low[rd_req[s].part]) begin
          rank_low_taken++;
          if (normal_waiting) begin
            fail($sformatf("bw: over-budget read of slice %0d taken while a normal read waits", s
                 ));
          end
        end
      end
      for (int u = 0; u < UNC_STREAMS; u++) begin
        if (unc_valid[u] && unc_ready[u] && !unc_req[u].write &&
            bw_vec.rd_low[unc_req[u].part]) begin
          rank_low_taken++;
          if (normal_waiting) begin
            fail($sformatf(
                 "bw: over-budget read of stream %0d taken while a normal read waits", u));
          end
        end
      end
    end
  end

  // Random fills, write-backs and pieces of every partition
  task automatic bw_traffic(int count);
    la_t la;
    fork
      begin
        for (int i = 0; i < count; i++) begin
          la = pick_line();
          if ($urandom_range(2) != 0) send_fill(la);
          else send_wb(la, random_mask(), random_line());
          if ($urandom_range(2) == 0) @(posedge clk);
        end
      end
      begin
        for (int i = 0; i < count / 4; i++) begin
          send_random_unc($urandom_range(UNC_STREAMS - 1), $urandom_range(1));
          repeat ($urandom_range(3)) @(posedge clk);
        end
      end
    join
  endtask

  task automatic phase_bw();
    localparam int unsigned LOW_PART = 4;
    localparam int unsigned NORMAL_PART = 2;
    bit done;

    // Steady settings, every hard partition watched for its overshoot
    u_mem.set_ready_rate(80);
    u_mem.set_latency_jitter(20);
    iso_rate = 20;
    set_bw(0, BW_HARD, 410, 8);
    set_bw(1, BW_SOFT, 205, 4);
    set_bw(2, BW_OFF, 1024, 16);
    set_bw(3, BW_HARD, 2048, 64);
    set_bw(4, BW_SOFT, 0, 1);
    set_bw(5, BW_HARD, 100, 2);
    set_bw(6, BW_OFF, 0, 0);
    set_bw(7, BW_SOFT, 4095, 1023);
    overshoot_watch = 8'b0010_1001;
    bw_traffic(600);
    wait_drained();
    overshoot_watch = '0;
    for (int p = 0; p < PARTS; p++) begin
      $display("bw: partition %0d read count at least %0d/4096 lines, %0d read and %0d write lines",
               p, lowest_rd[p], exp_rd_lines[p], exp_wr_lines[p]);
    end

    // Settings and commits change under traffic
    done = 1'b0;
    fork
      begin
        bw_traffic(400);
        done = 1'b1;
      end
      begin
        while (!done) begin
          int p = $urandom_range(PARTS - 1);
          case ($urandom_range(3))
            0: set_bw(p, BW_OFF, $urandom_range(4095), $urandom_range(1023));
            1: set_bw(p, BW_SOFT, $urandom_range(4095), $urandom_range(1, 16));
            2: set_bw(p, BW_HARD, $urandom_range(256, 4095), $urandom_range(1, 16));
            default: commit_pending <= !commit_pending;
          endcase
          repeat ($urandom_range(20, 150)) @(posedge clk);
        end
      end
    join
    for (int p = 0; p < PARTS; p++) set_bw(p, BW_OFF, 0, 0);
    commit_pending <= 1'b0;
    wait_drained();

    // Over-budget reads, isochronous and queued first, wait for the normal reads
    set_bw(LOW_PART, BW_SOFT, 0, 1);
    iso_rate = 0;
    u_mem.set_latency_jitter(0);
    for (int round = 0; round < 2; round++) begin
      u_mem.set_ready_rate(0);
      repeat (4) @(posedge clk);
      for (int k = 0; k < 2; k++) begin
        for (int s = 0; s < SERVED; s++) begin
          if (s % 2 == round) send_fill(pick_line_of(s), 1'b1, LOW_PART);
        end
        send_unc(round, 1'b0, UNC_BASE + PA_W'(round) * 40'h100_0000 + PA_W'(64 * k), 5, 2, '0, '0,
                 1'b1, LOW_PART);
      end
      repeat (4) @(posedge clk);
      for (int k = 0; k < 2; k++) begin
        for (int s = 0; s < SERVED; s++) begin
          if (s % 2 != round) send_fill(pick_line_of(s), 1'b0, NORMAL_PART);
        end
        send_unc(1 - round, 1'b0, UNC_BASE + PA_W'(1 - round) * 40'h100_0000 + PA_W'(64 * k), 5, 2,
                 '0, '0, 1'b0, NORMAL_PART);
      end
      repeat (16) @(posedge clk);
      rank_watch = 1'b1;
      u_mem.set_ready_rate(100);
      wait_drained();
      rank_watch = 1'b0;
    end
    if (rank_low_taken == 0) fail("bw: no over-budget read was taken under the rank check");
    set_bw(LOW_PART, BW_OFF, 0, 0);
    repeat (4) @(posedge clk);
    u_mem.set_ready_rate(100);
    $display("bw: done at cycle %0d", cycle);
  endtask

  `include "hly_mem_port_tb_order.svh"

  // Phases to run, from +PHASES=name,name (all by default)
  string phases;
  bit mem_errors;

  function automatic bit run_phase(string name);
    if (phases == "all") return 1'b1;
    for (int i = 0; i + name.len() <= phases.len(); i++) begin
      if (phases.substr(i, i + name.len() - 1) == name) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Final checks
  // ==========================================================================

  function automatic bit err_match(err_rec_t a, err_rec_t b, bit with_src);
    return a.cause == b.cause && a.addr == b.addr && (!with_src || a.src == b.src);
  endfunction

  function automatic void check_errors_logged();
    bit used  [int];
    bit found;
    foreach (err_required[i]) begin
      found = 1'b0;
      foreach (err_seen[j]) begin
        if (!used.exists(j) && err_match(err_required[i], err_seen[j], 1'b1)) begin
          used[j] = 1'b1;
          found   = 1'b1;
          break;
        end
      end
      if (!found) begin
        fail($sformatf(
             "no %s logged for 0x%0h from source %0d",
             err_required[i].cause.name(),
             err_required[i].addr,
             err_required[i].src
             ));
        foreach (err_seen[j]) begin
          if (err_seen[j].addr[PA_W-1:8] == err_required[i].addr[PA_W-1:8]) begin
            $display("  logged in the same block: %s at 0x%0h from source %0d",
                     err_seen[j].cause.name(), err_seen[j].addr, err_seen[j].src);
          end
        end
      end
    end
    foreach (err_seen[j]) begin
      if (used.exists(j)) continue;
      found = 1'b0;
      foreach (err_allowed[i]) begin
        if (err_match(err_allowed[i], err_seen[j], 1'b0)) found = 1'b1;
      end
      foreach (err_required[i]) begin
        if (err_match(err_required[i], err_seen[j], 1'b0)) found = 1'b1;
      end
      if (!found) begin
        fail($sformatf(
             "unexpected error logged: %s at 0x%0h from source %0d",
             err_seen[j].cause.name(),
             err_seen[j].addr,
             err_seen[j].src
             ));
      end
    end
  endfunction

  function automatic void check_image();
    int differ = 0;
    foreach (ref_image[addr]) begin
      if (mem_read_byte(addr) !== ref_image[addr]) begin
        if (differ < 8) begin
          fail($sformatf(
               "memory byte 0x%0h is 0x%02h, expected 0x%02h",
               addr,
               mem_read_byte(
                   addr
               ),
               ref_image[addr]
               ));
        end
        differ++;
      end
    end
    if (differ != 0) fail($sformatf("%0d memory bytes differ", differ));
  endfunction

  initial begin
    cfg = '0;
    cfg.part_mask = '1;
    cfg.age_limit = age_t'(64);
    cfg.coalesce_wait = 8'd8;
    for (int s = 0; s < SERVED; s++) begin
      for (int id = 0; id < MSHRS; id++) free_mshr[s].push_back(id);
      for (int id = 0; id < WBB_IDS; id++) free_wbb[s].push_back(id);
    end
    for (int u = 0; u < UNC_STREAMS; u++) unc_axi_id[u] = -1;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    if (!$value$plusargs("PHASES=%s", phases)) phases = "all";
    mem_errors = !$test$plusargs("NO_MEM_ERRORS");
    wr_order.trace = $test$plusargs("ORDER_TRACE");
    rd_order.trace = $test$plusargs("ORDER_TRACE");
    if (run_phase("basic")) phase_basic();
    if (run_phase("coalesce")) phase_coalesce();
    if (run_phase("wrate")) phase_wrate();
    if (run_phase("pools")) phase_pools();
    if (run_phase("errors")) phase_errors();
    if (run_phase("uncached")) phase_uncached();
    if (run_phase("random")) phase_random(3000);
    if (run_phase("storm")) phase_storm();
    if (run_phase("iso")) phase_iso();
    if (run_phase("bw")) phase_bw();
    if (run_phase("aw_class")) phase_aw_class();
    if (run_phase("aw_budget")) phase_aw_budget();
    if (run_phase("aw_age")) phase_aw_age();
    if (run_phase("slot_entry")) phase_slot_entry();
    if (run_phase("ar_order")) phase_ar_order();
    if (run_phase("order_mix")) phase_order_mix(400);

    check_errors_logged();
    check_image();
    check_charges();
    $display(
        "AXI: %0d read bursts, %0d write bursts of %0d beats, %0d reads and %0d writes at most in flight",
        ar_bursts, aw_bursts, aw_beats_total, ar_max_in_flight, aw_max_in_flight);
    u_mem.print_stats();
    wr_order.report();
    rd_order.report();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
