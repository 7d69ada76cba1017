// ============================================================================
// tb_host.sv : host port unit testbench with crossbar and memory stand-ins
// ============================================================================

`timescale 1ns / 1ps

module tb_host;
  import hly_pkg::*;
  import hly_axi_host_pkg::*;

  localparam int unsigned HOST = 1;
  localparam longint WATCHDOG = 400_000;

  // Window table: host MiB 0x00w translates to 0x20w
  localparam int W_NORMAL = 0;
  localparam int W_DISCARD = 1;
  localparam int W_OVERWRITE = 2;
  localparam int W_BYPASS = 3;
  localparam int W_UNCACHED = 4;
  localparam int W_ISO = 5;
  localparam int W_RING = 6;
  localparam int W_LATE = 7;
  localparam int W_USED = 8;
  localparam logic [19:0] MB_NONE = 20'h00F;
  localparam int OVERWRITE_RING = 5;

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   enable = 1'b0;
  longint cycle = 0;
  int     errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG) $fatal(1, "watchdog: no end of test after %0d cycles", cycle);
  end

  function automatic void fail(string msg);
    errors++;
    $error("tb_host @%0d: %s", cycle, msg);
  endfunction

  // ==========================================================================
  // Unit
  // ==========================================================================

  logic                             awvalid;
  logic                             awready;
  logic           [  HOST_ID_W-1:0] awid;
  pa_t                              awaddr;
  logic           [            7:0] awlen;
  logic           [            2:0] awsize;
  logic           [            1:0] awburst;
  logic                             awlock;
  logic           [            3:0] awcache;
  logic           [            2:0] awprot;
  logic           [            3:0] awqos;
  logic           [HOST_USER_W-1:0] awuser;
  logic                             wvalid;
  logic                             wready;
  logic           [HOST_DATA_W-1:0] wdata;
  logic           [HOST_STRB_W-1:0] wstrb;
  logic                             wlast;
  logic                             bvalid;
  logic                             bready;
  logic           [  HOST_ID_W-1:0] bid;
  logic           [            1:0] bresp;
  logic                             arvalid;
  logic                             arready;
  logic           [  HOST_ID_W-1:0] arid;
  pa_t                              araddr;
  logic           [            7:0] arlen;
  logic           [            2:0] arsize;
  logic           [            1:0] arburst;
  logic                             arlock;
  logic           [            3:0] arcache;
  logic           [            2:0] arprot;
  logic           [            3:0] arqos;
  logic           [HOST_USER_W-1:0] aruser;
  logic                             rvalid;
  logic                             rready;
  logic           [  HOST_ID_W-1:0] rid;
  logic           [HOST_DATA_W-1:0] rdata;
  logic           [            1:0] rresp;
  logic                             rlast;

  hly_win_table_t                   win_active;
  hly_win_table_t                   win_shadow;
  logic           [    WINDOWS-1:0] win_changed;
  logic                             commit_pending;
  logic           [    WINDOWS-1:0] win_busy;
  hly_cfg_t                         cfg;
  logic           [ FULL_SLICES-1:0][PARTS-1:0] at_cap;
  logic           [       PARTS-1:0] rd_hold;

  logic                             req_valid;
  hly_req_t                         req;
  logic                             req_ready;
  logic                             rsp_valid;
  hly_rsp_t                         rsp;
  logic                             unc_valid;
  hly_unc_req_t                     unc;
  logic                             unc_ready;
  logic                             unc_rsp_valid;
  hly_unc_rsp_t                     unc_rsp;
  logic                             err_valid;
  hly_err_t                         err;

  hly_host_port #(
      .HOST_ID(HOST)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_enable        (enable),
      .i_awvalid       (awvalid),
      .o_awready       (awready),
      .i_awid          (awid),
      .i_awaddr        (awaddr),
      .i_awlen         (awlen),
      .i_awsize        (awsize),
      .i_awburst       (awburst),
      .i_awuser        (awuser),
      .i_wvalid        (wvalid),
      .o_wready        (wready),
      .i_wdata         (wdata),
      .i_wstrb         (wstrb),
      .i_wlast         (wlast),
      .o_bvalid        (bvalid),
      .i_bready        (bready),
      .o_bid           (bid),
      .o_bresp         (bresp),
      .i_arvalid       (arvalid),
      .o_arready       (arready),
      .i_arid          (arid),
      .i_araddr        (araddr),
      .i_arlen         (arlen),
      .i_arsize        (arsize),
      .i_arburst       (arburst),
      .i_aruser        (aruser),
      .o_rvalid        (rvalid),
      .i_rready        (rready),
      .o_rid           (rid),
      .o_rdata         (rdata),
      .o_rresp         (rresp),
      .o_rlast         (rlast),
      .i_win_active    (win_active),
      .i_win_shadow    (shadow_of(win_shadow)),
      .i_win_changed   (win_changed),
      .i_commit_pending(commit_pending),
      .o_win_busy      (win_busy),
      .i_ring_overwrite(cfg.ring_overwrite),
      .i_at_cap        (at_cap),
      .i_rd_hold       (rd_hold),
      .o_req_valid     (req_valid),
      .o_req           (req),
      .i_req_ready     (req_ready),
      .i_rsp_valid     (rsp_valid),
      .i_rsp           (rsp),
      .o_unc_valid     (unc_valid),
      .o_unc           (unc),
      .i_unc_ready     (unc_ready),
      .i_unc_rsp_valid (unc_rsp_valid),
      .i_unc_rsp       (unc_rsp),
      .o_err_valid     (err_valid),
      .o_err           (err)
  );

  // AXI manager; every transaction is checked here, none by the model
  hly_axi_host_bfm #(
      .PORT(HOST),
      .ID_W(HOST_ID_W)
  ) u_host (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_awvalid(awvalid),
      .i_awready(awready),
      .o_awid   (awid),
      .o_awaddr (awaddr),
      .o_awlen  (awlen),
      .o_awsize (awsize),
      .o_awburst(awburst),
      .o_awlock (awlock),
      .o_awcache(awcache),
      .o_awprot (awprot),
      .o_awqos  (awqos),
      .o_awuser (awuser),
      .o_wvalid (wvalid),
      .i_wready (wready),
      .o_wdata  (wdata),
      .o_wstrb  (wstrb),
      .o_wlast  (wlast),
      .i_bvalid (bvalid),
      .o_bready (bready),
      .i_bid    (bid),
      .i_bresp  (bresp),
      .o_arvalid(arvalid),
      .i_arready(arready),
      .o_arid   (arid),
      .o_araddr (araddr),
      .o_arlen  (arlen),
      .o_arsize (arsize),
      .o_arburst(arburst),
      .o_arlock (arlock),
      .o_arcache(arcache),
      .o_arprot (arprot),
      .o_arqos  (arqos),
      .o_aruser (aruser),
      .i_rvalid (rvalid),
      .o_rready (rready),
      .i_rid    (rid),
      .i_rdata  (rdata),
      .i_rresp  (rresp),
      .i_rlast  (rlast)
  );

  // ==========================================================================
  // Windows and settings
  // ==========================================================================

  function automatic hly_win_t make_window(int w, bit cacheable, hly_mode_e mode, bit iso, int part,
                                           int ring, bit nt, bit discard);
    hly_win_t win;
    win.en        = 1'b1;
    win.cacheable = cacheable;
    win.mode      = mode;
    win.iso       = iso;
    win.part      = part_t'(part);
    win.ring      = ring_t'(ring);
    win.nt        = nt;
    win.discard   = discard;
    win.base      = mb_t'(1 + w);
    win.limit     = mb_t'(1 + w);
    win.remap     = mb_t'(20'h201 + w);
    return win;
  endfunction

  initial begin
    win_active = '0;
    win_active[W_NORMAL] = make_window(W_NORMAL, 1, MODE_NORMAL, 0, 3, 0, 0, 0);
    win_active[W_DISCARD] = make_window(W_DISCARD, 1, MODE_NORMAL, 0, 1, 0, 1, 1);
    win_active[W_OVERWRITE] = make_window(W_OVERWRITE, 1, MODE_RING, 0, 2, OVERWRITE_RING, 0, 1);
    win_active[W_BYPASS] = make_window(W_BYPASS, 1, MODE_BYPASS, 0, 4, 0, 0, 0);
    win_active[W_UNCACHED] = make_window(W_UNCACHED, 0, MODE_NORMAL, 1, 5, 0, 0, 0);
    win_active[W_ISO] = make_window(W_ISO, 1, MODE_NORMAL, 1, 6, 0, 1, 0);
    win_active[W_RING] = make_window(W_RING, 1, MODE_RING, 0, 7, 2, 0, 1);
    win_shadow = win_active;
    win_changed = '0;
    commit_pending = 1'b0;
    at_cap = '0;
    rd_hold = '0;
    cfg = '0;
    cfg.part_mask = '1;
    cfg.ring_overwrite = RINGS'(1) << OVERWRITE_RING;
    cfg.age_limit = 8'd64;
    cfg.coalesce_wait = 8'd8;
  end

  function automatic addr_t host_addr(int w, addr_t offset);
    return {20'(1 + w), 20'h0} + offset;
  endfunction

  // Window of a translated line, or -1
  function automatic int window_of_la(la_t la);
    logic [19:0] mb;
    mb = la[LA_W-1:LA_W-20];
    if (mb >= 20'h201 && mb < 20'h201 + W_USED) return int'(mb - 20'h201);
    return -1;
  endfunction

  function automatic addr_t xlate(addr_t addr);
    if (addr[39:20] >= 20'h001 && addr[39:20] < 20'h001 + W_USED) return addr + 40'h200_0000_0;
    return '1;
  endfunction

  // ==========================================================================
  // Reference image and the stand-ins' memory
  // ==========================================================================

  // What the manager wrote
  logic [7:0] ref_image[addr_t];

  // What the unit's requests left behind in the stand-ins
  logic [7:0] dut_image[addr_t];

  function automatic logic [7:0] ref_byte(addr_t translated);
    if (ref_image.exists(translated)) return ref_image[translated];
    return hly_mem_img_pkg::mem_fill_byte(translated);
  endfunction

  function automatic logic [7:0] dut_byte(addr_t translated);
    if (dut_image.exists(translated)) return dut_image[translated];
    return hly_mem_img_pkg::mem_fill_byte(translated);
  endfunction

  function automatic line_t dut_line(la_t la);
    line_t line;
    for (int lane = 0; lane < LINE_BYTES; lane++) line[8*lane+:8] = dut_byte({la, 6'(lane)});
    return line;
  endfunction

  function automatic void dut_write(la_t la, line_t data, mask_t mask);
    for (int lane = 0; lane < LINE_BYTES; lane++) begin
      if (mask[lane]) dut_image[{la, 6'(lane)}] = data[8*lane+:8];
    end
  endfunction

  function automatic addr_t lane_addr(hly_axi_txn txn, int beat, int lane);
    addr_t address;
    bit [STRB_W-1:0] lanes;
    address = beat_addr(txn.addr, txn.len, txn.size, txn.burst, beat);
    lanes   = beat_lanes(address, txn.size);
    if (!lanes[lane]) return '1;
    return {address[ADDR_W-1:BUS_SIZE], BUS_SIZE'(lane)};
  endfunction

  function automatic void apply_write(hly_axi_txn txn);
    int performed;
    addr_t address;
    performed = int'(txn.len) + 1;
    if (txn.wlast_beat < int'(txn.len)) performed = txn.wlast_beat + 1;
    for (int beat = 0; beat < performed; beat++) begin
      for (int lane = 0; lane < STRB_W; lane++) begin
        address = lane_addr(txn, beat, lane);
        if (address != '1 && txn.wstrb[beat][lane]) begin
          ref_image[xlate(address)] = txn.wdata[beat][8*lane+:8];
        end
      end
    end
  endfunction

  // Lines whose reads the stand-ins answer with an error, by translated line
  bit xbar_err_line[la_t];
  logic [1:0] unc_err_line[la_t];

  // ==========================================================================
  // Crossbar stand-in: requests performed when taken, answered out of order
  // ==========================================================================

  typedef struct {
    hly_rsp_t rsp;
    longint   due;
    bit       read;
  } pend_t;

  typedef struct {
    la_t     la;
    hly_op_e op;
    part_t   part;
    logic    nt;
    logic    iso;
    mask_t   mask;
  } seen_t;

  pend_t       xbar_pend           [   $];
  seen_t       xbar_seen           [   $];
  bit          xbar_lines          [la_t];
  int unsigned xbar_ready_pct = 80;
  int unsigned xbar_delay_min = 2;
  int unsigned xbar_delay_max = 40;
  int          reads_open = 0;
  int          reads_open_max = 0;
  int          expect_user = -1;

  function automatic hly_op_e allowed_op(int w, bit write, output bit either);
    either = 1'b0;
    if (w == W_BYPASS) return write ? OP_BYP_WRITE : OP_BYP_READ;
    if (write) return OP_WRITE;
    if (w == W_DISCARD || w == W_RING) begin
      either = 1'b1;
      return OP_CONSUME;
    end
    return OP_READ;
  endfunction

  function automatic void check_req(hly_req_t request);
    int w;
    bit either;
    bit write;
    hly_op_e op;
    logic nt;
    w = window_of_la(request.la);
    write = request.op inside {OP_WRITE, OP_BYP_WRITE};
    if (request.src !== src_t'(HOST)) fail($sformatf("request src %0d", request.src));
    if (w < 0 || w == W_UNCACHED) begin
      fail($sformatf(
           "line request 0x%0h op %s outside every cacheable window", request.la, request.op.name()
           ));
      return;
    end
    op = allowed_op(w, write, either);
    if (request.op != op && !(either && request.op == OP_READ)) begin
      fail($sformatf(
           "line 0x%0h in window %0d: op %s, expected %s",
           request.la,
           w,
           request.op.name(),
           op.name()
           ));
    end
    if (request.part !== win_active[w].part || request.iso !== win_active[w].iso) begin
      fail($sformatf(
           "line 0x%0h in window %0d: part %0d iso %b, expected %0d and %b",
           request.la,
           w,
           request.part,
           request.iso,
           win_active[w].part,
           win_active[w].iso
           ));
    end
    if (expect_user >= 0) begin
      nt = (expect_user == 1) ? 1'b0 : (expect_user == 2) ? 1'b1 : win_active[w].nt;
      if (request.nt !== nt) begin
        fail($sformatf(
             "line 0x%0h AxUSER %0d in window %0d: nt %b, expected %b",
             request.la,
             expect_user,
             w,
             request.nt,
             nt
             ));
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      xbar_pend.delete();
      reads_open <= 0;
      req_ready  <= 1'b0;
      rsp_valid  <= 1'b0;
    end else begin
      int pick_index;
      int due[$];
      int opened;
      opened = 0;
      due.delete();
      if (req_valid && req_ready) begin
        pend_t entry;
        check_req(req);
        xbar_seen.push_back('{req.la, req.op, req.part, req.nt, req.iso, req.mask});
        xbar_lines[req.la] = 1'b1;
        entry.rsp.src = req.src;
        entry.rsp.tag = req.tag;
        entry.rsp.data = dut_line(req.la);
        entry.read = !(req.op inside {OP_WRITE, OP_BYP_WRITE});
        entry.rsp.err = entry.read && xbar_err_line.exists(req.la);
        if (!entry.read) dut_write(req.la, req.data, req.mask);
        entry.due = cycle + longint'($urandom_range(xbar_delay_min, xbar_delay_max));
        xbar_pend.push_back(entry);
        if (entry.read) opened++;
      end
      rsp_valid <= 1'b0;
      foreach (xbar_pend[i]) if (xbar_pend[i].due <= cycle) due.push_back(i);
      if (due.size() != 0) begin
        pick_index = due[$urandom_range(due.size()-1)];
        rsp_valid <= 1'b1;
        rsp <= xbar_pend[pick_index].rsp;
        if (xbar_pend[pick_index].read) opened--;
        xbar_pend.delete(pick_index);
      end
      reads_open <= reads_open + opened;
      if (reads_open + opened > reads_open_max) reads_open_max = reads_open + opened;
      if (reads_open + opened > int'(ROB_LINES)) begin
        fail($sformatf(
             "%0d read lines outstanding, above the %0d of the reorder buffer",
             reads_open + opened,
             ROB_LINES
             ));
      end
      req_ready <= $urandom_range(99) < xbar_ready_pct;
    end
  end

  // ==========================================================================
  // Memory stand-in for the uncached stream: performed when taken, in order
  // ==========================================================================

  typedef struct {
    hly_unc_rsp_t rsp;
    longint       due;
  } unc_pend_t;

  unc_pend_t    unc_pend[$];
  hly_unc_req_t unc_seen[$];
  int unsigned  unc_ready_pct = 70;
  int unsigned  unc_delay_min = 4;
  int unsigned  unc_delay_max = 40;

  function automatic void check_piece(hly_unc_req_t piece);
    int nbytes;
    int first;
    int last;
    mask_t lanes;
    nbytes = 1 << piece.size;
    first  = int'(piece.addr[5:0]);
    last   = (first & ~(nbytes - 1)) + nbytes * (int'(piece.len) + 1) - 1;
    if (window_of_la(piece.addr[PA_W-1:6]) != W_UNCACHED) begin
      fail($sformatf("uncached piece at 0x%010h outside the uncached window", piece.addr));
    end
    if (piece.part !== win_active[W_UNCACHED].part || piece.iso !== win_active[W_UNCACHED].iso) begin
      fail($sformatf(
           "uncached piece at 0x%010h: part %0d iso %b, expected %0d and %b",
           piece.addr,
           piece.part,
           piece.iso,
           win_active[W_UNCACHED].part,
           win_active[W_UNCACHED].iso
           ));
    end
    if (piece.size > 3'd5 || last > 63) begin
      fail($sformatf(
           "uncached piece at 0x%010h size %0d len %0d leaves its 64-byte block",
           piece.addr,
           piece.size,
           piece.len
           ));
    end
    lanes = '0;
    for (int lane = first; lane <= last && lane < 64; lane++) lanes[lane] = 1'b1;
    if (piece.write && (piece.strb & ~lanes) != '0) begin
      fail($sformatf(
           "uncached write piece at 0x%010h has strobes 0x%016h outside its bytes",
           piece.addr,
           piece.strb
           ));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      unc_pend.delete();
      unc_ready     <= 1'b0;
      unc_rsp_valid <= 1'b0;
    end else begin
      if (unc_valid && unc_ready) begin
        unc_pend_t entry;
        la_t la;
        la = unc.addr[PA_W-1:6];
        check_piece(unc);
        unc_seen.push_back(unc);
        entry.rsp.write = unc.write;
        entry.rsp.tag   = unc.tag;
        entry.rsp.resp  = unc_err_line.exists(la) ? unc_err_line[la] : 2'b00;
        entry.rsp.data  = unc.write ? '0 : dut_line(la);
        if (unc.write && entry.rsp.resp == 2'b00) dut_write(la, unc.data, unc.strb);
        entry.due = cycle + longint'($urandom_range(unc_delay_min, unc_delay_max));
        if (unc_pend.size() != 0 && entry.due < unc_pend[$].due) entry.due = unc_pend[$].due;
        unc_pend.push_back(entry);
      end
      unc_rsp_valid <= 1'b0;
      if (unc_pend.size() != 0 && unc_pend[0].due <= cycle) begin
        unc_rsp_valid <= 1'b1;
        unc_rsp <= unc_pend.pop_front().rsp;
      end
      unc_ready <= $urandom_range(99) < unc_ready_pct;
    end
  end

  // ==========================================================================
  // Error log port
  // ==========================================================================

  hly_err_t err_seen[$];

  always @(posedge clk) begin
    if (rst_n && err_valid) begin
      err_seen.push_back(err);
      if (err.src !== ERR_SRC_W'(HOST)) fail($sformatf("error logged with source %0d", err.src));
    end
  end

  function automatic int count_errors(hly_err_cause_e cause);
    int count = 0;
    foreach (err_seen[i]) if (err_seen[i].cause == cause) count++;
    return count;
  endfunction

  // ==========================================================================
  // Handshake assertions
  // ==========================================================================

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ))
  else fail("R dropped or changed before RREADY");

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else fail("B dropped or changed before BREADY");

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready |=> req_valid && $stable(
      req
  ))
  else fail("line request dropped or changed before ready");

  a_unc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    unc_valid && !unc_ready |=> unc_valid && $stable(
      unc
  ))
  else fail("uncached piece dropped or changed before ready");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awready, wready, arready, rvalid, bvalid, req_valid, unc_valid, err_valid}
  ))
  else fail("X on a valid or ready of the unit");

  a_held_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    !enable |-> !awready && !wready && !arready && !req_valid && !unc_valid)
  else fail("ready or request while the unit is not enabled");

  // W beats belong to AWs in order; WLAST closes each transaction's beats
  longint aw_taken = 0;
  longint w_index = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_taken = 0;
      w_index  = 0;
    end else begin
      if (awvalid && awready) aw_taken++;
      if (wvalid && wready) begin
        if (w_index >= aw_taken) fail("W beat taken before its AW was accepted");
        if (wlast) w_index++;
      end
    end
  end

  // ==========================================================================
  // Checks of finished transactions
  // ==========================================================================

  class expect_t;
    bit   [DATA_W-1:0] data [$];
    bit   [STRB_W-1:0] lanes[$];
    logic [       1:0] resp [$];
  endclass

  // Expected beats from the reference, with the response of each beat
  function automatic expect_t snapshot(hly_axi_txn txn, logic [1:0] txn_resp);
    expect_t expected;
    addr_t address;
    bit [DATA_W-1:0] data;
    bit [STRB_W-1:0] lanes;
    logic [1:0] resp;
    expected = new();
    for (int beat = 0; beat <= int'(txn.len); beat++) begin
      data  = '0;
      lanes = '0;
      resp  = txn_resp;
      for (int lane = 0; lane < STRB_W; lane++) begin
        address = lane_addr(txn, beat, lane);
        if (address == '1 || txn_resp != 2'b00) continue;
        data[8*lane+:8] = ref_byte(xlate(address));
        lanes[lane]     = 1'b1;
        if (xbar_err_line.exists(xlate(address) >> 6)) resp = 2'b10;
        if (unc_err_line.exists(xlate(address) >> 6)) resp = unc_err_line[xlate(address)>>6];
      end
      expected.data.push_back(data);
      expected.lanes.push_back(lanes);
      expected.resp.push_back(resp);
    end
    return expected;
  endfunction

  function automatic void check_read(hly_axi_txn txn, expect_t expected, string what);
    if (!txn.done || txn.rdata.size() != int'(txn.len) + 1) begin
      fail($sformatf(
           "%s: %0d of %0d beats (%s)", what, txn.rdata.size(), txn.len + 1, txn.describe()));
      return;
    end
    for (int beat = 0; beat <= int'(txn.len); beat++) begin
      if (txn.resp[beat] !== expected.resp[beat]) begin
        fail($sformatf(
             "%s: beat %0d RRESP %0d, expected %0d (%s)",
             what,
             beat,
             txn.resp[beat],
             expected.resp[beat],
             txn.describe()
             ));
        return;
      end
      if (expected.resp[beat] != 2'b00) continue;
      for (int lane = 0; lane < STRB_W; lane++) begin
        if (expected.lanes[beat][lane] &&
            txn.rdata[beat][8*lane+:8] !== expected.data[beat][8*lane+:8]) begin
          fail($sformatf(
               "%s: beat %0d byte 0x%010h is 0x%02h, expected 0x%02h (%s)",
               what,
               beat,
               lane_addr(
                   txn, beat, lane
               ),
               txn.rdata[beat][8*lane+:8],
               expected.data[beat][8*lane+:8],
               txn.describe()
               ));
          return;
        end
      end
    end
  endfunction

  function automatic void check_b(hly_axi_txn txn, logic [1:0] resp, string what);
    if (!txn.done || txn.resp.size() == 0) fail($sformatf("%s: no B (%s)", what, txn.describe()));
    else if (txn.resp[0] !== resp) begin
      fail($sformatf("%s: BRESP %0d, expected %0d (%s)", what, txn.resp[0], resp, txn.describe()));
    end
  endfunction

  // Every byte a write performed is in the stand-ins' memory when B arrives
  function automatic void check_performed(hly_axi_txn txn, string what);
    int performed;
    addr_t address;
    performed = int'(txn.len) + 1;
    if (txn.wlast_beat < int'(txn.len)) performed = txn.wlast_beat + 1;
    for (int beat = 0; beat < performed; beat++) begin
      for (int lane = 0; lane < STRB_W; lane++) begin
        address = lane_addr(txn, beat, lane);
        if (address == '1 || !txn.wstrb[beat][lane]) continue;
        if (dut_byte(xlate(address)) !== ref_byte(xlate(address))) begin
          fail($sformatf(
               "%s: byte 0x%010h not written when B arrived (%s)", what, address, txn.describe()));
          return;
        end
      end
    end
  endfunction

  task automatic wait_txn(hly_axi_txn txn, string what, longint limit = 50_000);
    longint start;
    start = cycle;
    while (!txn.done) begin
      if (cycle - start > limit) begin
        fail($sformatf("%s: not complete after %0d cycles (%s)", what, limit, txn.describe()));
        return;
      end
      @(posedge clk);
    end
  endtask

  task automatic wait_idle(longint limit);
    longint start;
    start = cycle;
    while (u_host.pending() != 0) begin
      if (cycle - start > limit) begin
        fail($sformatf("host not idle after %0d cycles, %0d open", limit, u_host.pending()));
        return;
      end
      @(posedge clk);
    end
  endtask

  // A read pushed now and checked when done
  task automatic read_check(hly_axi_txn txn, logic [1:0] resp, string what);
    expect_t expected;
    txn.model_on = 1'b0;
    expected = snapshot(txn, resp);
    u_host.push(txn);
    wait_txn(txn, what);
    check_read(txn, expected, what);
  endtask

  `include "tb_host_tests.svh"

  // ==========================================================================
  // Start and end
  // ==========================================================================

  task automatic start_unit();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3 + $urandom_range(20)) @(posedge clk);
    enable <= 1'b1;
    @(posedge clk);
  endtask

  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "bursts";
    start_unit();
    case (test)
      "bursts": test_bursts();
      "errors": test_errors();
      "ops": test_ops();
      "uncached": test_uncached();
      "rob": test_rob();
      "reset": test_reset();
      "commit": test_commit();
      "commit_register": test_commit_register();
      "bw_hold": test_bw_hold();
      default: fail($sformatf("no test named %s", test));
    endcase
    wait_idle(100_000);
    u_host.report();
    $display("tb_host %s: %0d line requests, %0d uncached pieces, %0d read lines at most open",
             test, xbar_seen.size(), unc_seen.size(), reads_open_max);
    errors += u_host.errors;
    $display("tb_host %s: %0d errors after %0d cycles", test, errors, cycle);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
