// ============================================================================
// host_smoke_tb.sv : host port smoke test with slice and memory stand-ins
// ============================================================================

module host_smoke_tb;
  import hly_pkg::*;

  localparam int unsigned HOST = 2;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned ROUNDS = 40;
  localparam int unsigned PER_ROUND = 24;
  localparam int unsigned SPAN = 16384;

  // Host MiB of each window; every window translates by the same offset
  localparam mb_t MB_CACHED = 20'h00001;
  localparam mb_t MB_UNCACHED = 20'h00002;
  localparam mb_t MB_BYPASS = 20'h00003;
  localparam mb_t MB_DISCARD = 20'h00004;
  localparam mb_t MB_OVERWRITE = 20'h00005;
  localparam mb_t MB_NONE = 20'h00006;
  localparam mb_t MB_SHIFT = 20'h00400;

  localparam logic [1:0] FIXED = 2'd0;
  localparam logic [1:0] INCR = 2'd1;
  localparam logic [1:0] WRAP = 2'd2;
  localparam logic [1:0] OKAY = 2'd0;
  localparam logic [1:0] SLVERR = 2'd2;
  localparam logic [1:0] DECERR = 2'd3;

  // Host lines whose reads the stand-ins answer with an error
  localparam pa_t POISON_CACHED = 40'h00_0010_0F80;
  localparam pa_t POISON_UNCACHED = 40'h00_0020_0F80;

  // ==========================================================================
  // Clock, reset and the unit
  // ==========================================================================

  logic clk;
  logic rst_n;
  logic enable;
  longint unsigned cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG);
    end
  end

  logic                             awvalid;
  logic                             awready;
  logic           [  HOST_ID_W-1:0] awid;
  pa_t                              awaddr;
  logic           [            7:0] awlen;
  logic           [            2:0] awsize;
  logic           [            1:0] awburst;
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
      .i_at_cap        ('0),
      .i_rd_hold       ('0),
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

  // ==========================================================================
  // Address arithmetic of the testbench
  // ==========================================================================

  function automatic pa_t translate(pa_t addr);
    return {addr[PA_W-1:20] + MB_SHIFT, addr[19:0]};
  endfunction

  function automatic logic [7:0] initial_byte(pa_t addr);
    return addr[7:0] ^ addr[15:8] ^ addr[23:16] ^ addr[31:24] ^ 8'hA5;
  endfunction

  // AXI beat address, beats counted from 0
  function automatic pa_t beat_addr(pa_t start, int size, int len, logic [1:0] burst, int beat);
    longint unsigned bytes;
    longint unsigned aligned;
    longint unsigned total;
    longint unsigned boundary;
    longint unsigned addr;
    bytes   = longint'(1) << size;
    aligned = (longint'(start) / bytes) * bytes;
    case (burst)
      FIXED:   return start;
      WRAP: begin
        total    = bytes * longint'(len + 1);
        boundary = (longint'(start) / total) * total;
        addr     = aligned + longint'(beat) * bytes;
        if (addr >= boundary + total) begin
          addr = addr - total;
        end
        return pa_t'(addr);
      end
      default: return (beat == 0) ? start : pa_t'(aligned + longint'(beat) * bytes);
    endcase
  endfunction

  // Byte lanes of the beat at addr
  function automatic logic [HOST_STRB_W-1:0] lanes_of(pa_t addr, int size);
    int unsigned low;
    int unsigned high;
    logic [HOST_STRB_W-1:0] lanes;
    low   = int'(addr % HOST_STRB_W);
    high  = int'((((addr >> size) << size) + (pa_t'(1) << size) - 1) % HOST_STRB_W);
    lanes = '0;
    for (int unsigned lane = low; lane <= high; lane++) begin
      lanes[lane] = 1'b1;
    end
    return lanes;
  endfunction

  function automatic logic [1:0] window_err(pa_t addr);
    mb_t mb;
    mb = addr[PA_W-1:20];
    if ((mb >= MB_CACHED) && (mb <= MB_OVERWRITE)) begin
      return OKAY;
    end
    return DECERR;
  endfunction

  // ==========================================================================
  // Memory image: the stand-ins' memory and the expected image
  // ==========================================================================

  logic [7:0] mem  [pa_t];
  logic [7:0] image[pa_t];

  function automatic logic [7:0] mem_byte(pa_t addr);
    return mem.exists(addr) ? mem[addr] : initial_byte(addr);
  endfunction

  function automatic logic [7:0] image_byte(pa_t addr);
    return image.exists(addr) ? image[addr] : initial_byte(translate(addr));
  endfunction

  function automatic line_t mem_line(la_t la);
    line_t line;
    for (int unsigned byte_idx = 0; byte_idx < LINE_BYTES; byte_idx++) begin
      line[byte_idx*8+:8] = mem_byte({la, 6'd0} + pa_t'(byte_idx));
    end
    return line;
  endfunction

  // ==========================================================================
  // Expectations
  // ==========================================================================

  typedef struct {
    logic [HOST_DATA_W-1:0] data;
    logic [HOST_STRB_W-1:0] lanes;
    logic [1:0]             resp;
    logic                   last;
    logic                   line_end;
  } beat_t;

  typedef struct {
    logic [HOST_ID_W-1:0]   id;
    pa_t                    addr;
    logic [7:0]             len;
    logic [2:0]             size;
    logic [1:0]             burst;
    logic [HOST_USER_W-1:0] user;
  } ax_t;

  typedef struct {
    logic [HOST_DATA_W-1:0] data;
    logic [HOST_STRB_W-1:0] strb;
    logic                   last;
  } w_t;

  typedef struct {
    hly_err_cause_e cause;
    pa_t            addr;
  } err_t;

  beat_t exp_r[64][$];
  logic [1:0] exp_b[64][$];
  err_t exp_err[$];
  ax_t ar_q[$];
  ax_t aw_q[$];
  w_t w_q[$];
  int unsigned failures;
  int unsigned interleaved;
  logic [63:0] in_read;
  logic line_open;
  logic [HOST_ID_W-1:0] line_id;
  int unsigned r_open;
  int unsigned b_open;
  int unsigned errors_seen;
  int unsigned beats_seen;

  function automatic void fail(string msg);
    failures++;
    $error("%s", msg);
  endfunction

  function automatic logic [1:0] burst_err(ax_t ax);
    longint unsigned bytes;
    longint unsigned start;
    bytes = longint'(1) << ax.size;
    if (window_err(ax.addr) != OKAY) begin
      return DECERR;
    end
    if (ax.size > 5) begin
      return SLVERR;
    end
    if (ax.burst == INCR) begin
      start = (longint'(ax.addr) / bytes) * bytes;
      if ((start % 4096) + bytes * longint'(ax.len + 1) > 4096) begin
        return SLVERR;
      end
    end
    if (ax.burst == WRAP) begin
      if (!(ax.len inside {1, 3, 7, 15}) || (longint'(ax.addr) % bytes != 0)) begin
        return SLVERR;
      end
    end
    return OKAY;
  endfunction

  function automatic logic poisoned(pa_t addr);
    return ((addr >> 6) == (POISON_CACHED >> 6)) || ((addr >> 6) == (POISON_UNCACHED >> 6));
  endfunction

  task automatic issue_read(ax_t ax);
    logic [1:0] refused;
    beat_t beat;
    pa_t addr;
    refused = burst_err(ax);
    for (int n = 0; n <= int'(ax.len); n++) begin
      addr = beat_addr(ax.addr, ax.size, ax.len, ax.burst, n);
      beat.data = '0;
      beat.lanes = '0;
      beat.last = (n == int'(ax.len));
      beat.line_end = beat.last || (ax.burst == FIXED) ||
          ((beat_addr(ax.addr, ax.size, ax.len, ax.burst, n + 1) >> 6) != (addr >> 6));
      if (refused != OKAY) begin
        beat.resp = refused;
      end else if (poisoned(addr)) begin
        beat.resp = SLVERR;
      end else begin
        beat.resp  = OKAY;
        beat.lanes = lanes_of(addr, ax.size);
        for (int unsigned lane = 0; lane < HOST_STRB_W; lane++) begin
          beat.data[lane*8+:8] = image_byte(((addr >> 5) << 5) + pa_t'(lane));
        end
      end
      exp_r[ax.id].push_back(beat);
    end
    if (refused != OKAY) begin
      exp_err.push_back('{cause: (refused == DECERR) ? ERR_DECERR : ERR_BURST, addr: ax.addr});
    end
    r_open++;
    ar_q.push_back(ax);
  endtask

  // beats_sent differs from len+1 for early and late WLAST
  task automatic issue_write(ax_t ax, int beats_sent);
    logic [1:0] refused;
    logic [1:0] resp;
    pa_t addr;
    w_t w;
    refused = burst_err(ax);
    for (int n = 0; n < beats_sent; n++) begin
      addr = beat_addr(ax.addr, ax.size, ax.len, ax.burst, (n <= int'(ax.len)) ? n : int'(ax.len));
      w.data = {8{$urandom()}};
      w.strb = (refused == OKAY) ? lanes_of(addr, ax.size) : '1;
      if ($urandom_range(0, 3) == 0) begin
        w.strb = w.strb & HOST_STRB_W'({$urandom()});
      end
      w.last = (n == beats_sent - 1);
      if ((refused == OKAY) && (n <= int'(ax.len))) begin
        for (int unsigned lane = 0; lane < HOST_STRB_W; lane++) begin
          if (w.strb[lane]) begin
            image[((addr>>5)<<5)+pa_t'(lane)] = w.data[lane*8+:8];
          end
        end
      end
      w_q.push_back(w);
    end
    resp = refused;
    if ((refused == OKAY) && (beats_sent != int'(ax.len) + 1)) begin
      resp = SLVERR;
      exp_err.push_back('{cause: ERR_WLAST, addr: ax.addr});
    end
    if (refused != OKAY) begin
      exp_err.push_back('{cause: (refused == DECERR) ? ERR_DECERR : ERR_BURST, addr: ax.addr});
    end
    exp_b[ax.id].push_back(resp);
    b_open++;
    aw_q.push_back(ax);
  endtask

  // ==========================================================================
  // AXI drivers and monitors
  // ==========================================================================

  int unsigned ready_pct;
  int unsigned drive_pct;
  logic ar_fire;
  logic aw_fire;
  logic w_fire;
  int unsigned aw_done;
  int unsigned w_txn_started;
  logic w_in_txn;

  always @(posedge clk) begin
    ar_fire = arvalid && arready;
    aw_fire = awvalid && awready;
    w_fire  = wvalid && wready;
    if (rst_n && aw_fire) begin
      aw_done++;
    end
    if (rst_n && w_fire) begin
      if (!w_in_txn) begin
        w_txn_started++;
        if (w_txn_started > aw_done) begin
          fail($sformatf("W beat taken before its AW"));
        end
      end
      w_in_txn = !wlast;
    end
  end

  always @(negedge clk) begin
    if (ar_fire || !rst_n) begin
      arvalid <= 1'b0;
    end
    if ((!arvalid || ar_fire) && (ar_q.size() != 0) && ($urandom_range(0, 99) < drive_pct)) begin
      ax_t ax;
      ax = ar_q.pop_front();
      arvalid <= 1'b1;
      arid    <= ax.id;
      araddr  <= ax.addr;
      arlen   <= ax.len;
      arsize  <= ax.size;
      arburst <= ax.burst;
      aruser  <= ax.user;
    end
    ar_fire = 1'b0;
  end

  always @(negedge clk) begin
    if (aw_fire) begin
      awvalid <= 1'b0;
    end
    if ((!awvalid || aw_fire) && (aw_q.size() != 0) && ($urandom_range(0, 99) < drive_pct)) begin
      ax_t ax;
      ax = aw_q.pop_front();
      awvalid <= 1'b1;
      awid    <= ax.id;
      awaddr  <= ax.addr;
      awlen   <= ax.len;
      awsize  <= ax.size;
      awburst <= ax.burst;
      awuser  <= ax.user;
    end
    aw_fire = 1'b0;
  end

  // W may run ahead of AW on the bus; the port must still wait for the AW
  always @(negedge clk) begin
    if (w_fire) begin
      wvalid <= 1'b0;
    end
    if ((!wvalid || w_fire) && (w_q.size() != 0) && ($urandom_range(0, 99) < drive_pct)) begin
      w_t w;
      w = w_q.pop_front();
      wvalid <= 1'b1;
      wdata  <= w.data;
      wstrb  <= w.strb;
      wlast  <= w.last;
    end
    w_fire = 1'b0;
    rready <= ($urandom_range(0, 99) < ready_pct);
    bready <= ($urandom_range(0, 99) < ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n && rvalid && rready) begin
      beat_t beat;
      beats_seen++;
      if (exp_r[rid].size() == 0) begin
        fail($sformatf("R beat for ID %0d with none expected", rid));
      end else begin
        beat = exp_r[rid].pop_front();
        if (rresp != beat.resp) begin
          fail($sformatf("R ID %0d: RRESP %0d, expected %0d", rid, rresp, beat.resp));
        end
        if (rlast != beat.last) begin
          fail($sformatf("R ID %0d: RLAST %0d, expected %0d", rid, rlast, beat.last));
        end
        for (int unsigned lane = 0; lane < HOST_STRB_W; lane++) begin
          if (beat.lanes[lane] && (rdata[lane*8+:8] !== beat.data[lane*8+:8])) begin
            fail($sformatf(
                 "R ID %0d lane %0d: %h, expected %h",
                 rid,
                 lane,
                 rdata[lane*8+:8],
                 beat.data[lane*8+:8]
                 ));
          end
        end
        if (rlast) begin
          r_open--;
        end
        if (line_open && (rid != line_id)) begin
          fail($sformatf("R ID %0d cut into the line of ID %0d", rid, line_id));
        end
        for (int other = 0; other < 64; other++) begin
          if ((other != int'(rid)) && in_read[other]) begin
            interleaved++;
            break;
          end
        end
        in_read[rid] = !beat.last;
        line_open = !beat.line_end;
        line_id = rid;
      end
    end
    if (rst_n && bvalid && bready) begin
      if (exp_b[bid].size() == 0) begin
        fail($sformatf("B for ID %0d with none expected", bid));
      end else begin
        logic [1:0] resp;
        resp = exp_b[bid].pop_front();
        if (bresp != resp) begin
          fail($sformatf("B ID %0d: BRESP %0d, expected %0d", bid, bresp, resp));
        end
        b_open--;
      end
    end
    if (rst_n && err_valid) begin
      int found;
      found = -1;
      errors_seen++;
      for (int idx = 0; idx < exp_err.size(); idx++) begin
        if ((found < 0) && (exp_err[idx].cause == err.cause) && (exp_err[idx].addr == err.addr)) begin
          found = idx;
        end
      end
      if (found < 0) begin
        fail($sformatf("unexpected error report cause %0d addr %h", err.cause, err.addr));
      end else begin
        exp_err.delete(found);
      end
      if (err.src != ERR_SRC_W'(HOST)) begin
        fail($sformatf("error report source %0d", err.src));
      end
    end
  end

  // ==========================================================================
  // Uncached stream order: no read piece ahead of a write piece whose data
  // was complete by the read's AR handshake
  // ==========================================================================

  longint unsigned stream_w[$];
  longint unsigned stream_r[$];
  ax_t aw_taken[$];
  ax_t w_cur;
  logic w_active;
  logic w_discard;
  int w_beat;
  mask_t w_mask;

  function automatic logic stream_ok(ax_t ax);
    return (ax.addr[PA_W-1:20] == MB_UNCACHED) && (burst_err(ax) == OKAY);
  endfunction

  always @(posedge clk) begin
    if (rst_n && awvalid && awready) begin
      aw_taken.push_back('{id: awid, addr: awaddr, len: awlen, size: awsize, burst: awburst,
                         user: awuser});
    end
    if (rst_n && arvalid && arready) begin
      ax_t ax;
      ax = '{id: arid, addr: araddr, len: arlen, size: arsize, burst: arburst, user: aruser};
      if (stream_ok(ax)) begin
        for (int n = 0; n <= int'(ax.len); n++) begin
          if ((n == 0) || (ax.burst == FIXED) || ((beat_addr(
                  ax.addr, ax.size, ax.len, ax.burst, n
              ) >> 6) != (beat_addr(
                  ax.addr, ax.size, ax.len, ax.burst, n - 1
              ) >> 6))) begin
            stream_r.push_back(cycle);
          end
        end
      end
    end
    if (rst_n && wvalid && wready) begin
      pa_t  addr;
      logic visit_end;
      if (!w_active) begin
        w_cur     = aw_taken.pop_front();
        w_active  = 1'b1;
        w_discard = 1'b0;
        w_beat    = 0;
        w_mask    = '0;
      end
      if (stream_ok(w_cur) && !w_discard) begin
        addr = beat_addr(w_cur.addr, w_cur.size, w_cur.len, w_cur.burst, w_beat);
        w_mask = w_mask | (mask_t'(lanes_of(addr, w_cur.size) & wstrb) << (addr[5] ? 32 : 0));
        visit_end = (w_cur.burst == FIXED) || (w_beat == int'(w_cur.len)) || wlast ||
            ((beat_addr(w_cur.addr, w_cur.size, w_cur.len, w_cur.burst, w_beat + 1) >> 6) !=
             (addr >> 6));
        if (visit_end) begin
          if (w_mask != '0) begin
            stream_w.push_back(cycle);
          end
          w_mask = '0;
        end
        w_discard = (w_beat == int'(w_cur.len)) && !wlast;
      end
      w_beat++;
      w_active = !wlast;
    end
    if (rst_n && unc_valid && unc_ready) begin
      if (unc.write) begin
        if (stream_w.size() == 0) begin
          fail("uncached write piece with no write data behind it");
        end else begin
          longint unsigned t_write;
          t_write = stream_w.pop_front();
          if ((stream_r.size() != 0) && (stream_r[0] <= t_write)) begin
            fail($sformatf(
                 "write piece complete in cycle %0d passed a read piece of an AR taken in %0d",
                 t_write,
                 stream_r[0]
                 ));
          end
        end
      end else if (stream_r.size() == 0) begin
        fail("uncached read piece with no read behind it");
      end else begin
        longint unsigned t_read;
        t_read = stream_r.pop_front();
        if ((stream_w.size() != 0) && (stream_w[0] < t_read)) begin
          fail($sformatf(
               "read piece of an AR taken in cycle %0d passed a write piece complete in %0d",
               t_read,
               stream_w[0]
               ));
        end
      end
    end
  end

  // ==========================================================================
  // Slice stand-in: random latency, any order
  // ==========================================================================

  typedef struct {
    hly_req_t    req;
    longint unsigned due;
  } pend_t;

  pend_t slice_q[$];
  int unsigned slice_min;
  int unsigned slice_max;
  hly_op_e last_op[la_t];
  logic last_nt[la_t];
  int unsigned consume_count;

  function automatic hly_op_e expected_class(la_t la, logic write);
    mb_t mb;
    mb = la[LA_W-1:14] - MB_SHIFT;
    if (mb == MB_BYPASS) begin
      return write ? OP_BYP_WRITE : OP_BYP_READ;
    end
    return write ? OP_WRITE : OP_READ;
  endfunction

  always @(posedge clk) begin
    if (rst_n && req_valid && req_ready) begin
      logic write;
      mb_t  mb;
      write = (req.op == OP_WRITE) || (req.op == OP_BYP_WRITE);
      mb    = req.la[LA_W-1:14] - MB_SHIFT;
      if ((mb < MB_CACHED) || (mb > MB_OVERWRITE) || (mb == MB_UNCACHED)) begin
        fail($sformatf("line request outside the cacheable windows: la %h", req.la));
      end
      if (req.src != src_t'(HOST)) begin
        fail($sformatf("line request source %0d", req.src));
      end
      if ((req.op != expected_class(
              req.la, write
          )) && !((req.op == OP_CONSUME) && (mb == MB_DISCARD))) begin
        fail($sformatf("line request op %s for la %h", req.op.name(), req.la));
      end
      if (req.part != part_t'(mb)) begin
        fail($sformatf("line request part %0d for la %h", req.part, req.la));
      end
      if (req.iso != (mb == MB_BYPASS)) begin
        fail($sformatf("line request iso %0d for la %h", req.iso, req.la));
      end
      if (req.op == OP_CONSUME) begin
        consume_count++;
      end
      last_op[req.la] = req.op;
      last_nt[req.la] = req.nt;
      if (write) begin
        for (int unsigned byte_idx = 0; byte_idx < LINE_BYTES; byte_idx++) begin
          if (req.mask[byte_idx]) begin
            mem[{req.la, 6'd0}+pa_t'(byte_idx)] = req.data[byte_idx*8+:8];
          end
        end
      end
      slice_q.push_back('{req: req, due: cycle + longint'($urandom_range(slice_min, slice_max))});
    end
  end

  always @(negedge clk) begin
    int ready_idx[$];
    req_ready <= ($urandom_range(0, 99) < ready_pct);
    rsp_valid <= 1'b0;
    ready_idx.delete();
    foreach (slice_q[idx]) begin
      if (slice_q[idx].due <= cycle) begin
        ready_idx.push_back(idx);
      end
    end
    if (ready_idx.size() != 0) begin
      int pick;
      hly_req_t done;
      pick = ready_idx[$urandom_range(0, ready_idx.size()-1)];
      done = slice_q[pick].req;
      slice_q.delete(pick);
      rsp_valid <= 1'b1;
      rsp.src <= done.src;
      rsp.tag <= done.tag;
      rsp.data <= mem_line(done.la);
      rsp.err   <= ((done.op != OP_WRITE) && (done.op != OP_BYP_WRITE) &&
                    ({done.la, 6'd0} == translate(
          POISON_CACHED
      )));
    end
  end

  // ==========================================================================
  // Memory stand-in for the uncached stream: in order
  // ==========================================================================

  pend_t unc_q[$];
  int unsigned pieces;

  always @(posedge clk) begin
    if (rst_n && unc_valid && unc_ready) begin
      hly_req_t as_req;
      int unsigned first;
      first = int'(unc.addr[5:0]) & ~((1 << unc.size) - 1);
      if (unc.addr[PA_W-1:20] != MB_UNCACHED + MB_SHIFT) begin
        fail($sformatf("uncached piece outside its window: %h", unc.addr));
      end
      if (first + ((int'(unc.len) + 1) << unc.size) > LINE_BYTES) begin
        fail(
            $sformatf(
            "uncached piece crosses its line: addr %h size %0d len %0d", unc.addr, unc.size, unc.len
            ));
      end
      pieces++;
      as_req      = '0;
      as_req.tag  = unc.tag;
      as_req.la   = unc.addr[PA_W-1:6];
      as_req.mask = unc.strb;
      as_req.data = unc.data;
      as_req.op   = unc.write ? OP_WRITE : OP_READ;
      unc_q.push_back('{req: as_req, due: cycle + longint'($urandom_range(slice_min, slice_max))
                      });
    end
  end

  always @(negedge clk) begin
    unc_ready     <= ($urandom_range(0, 99) < ready_pct);
    unc_rsp_valid <= 1'b0;
    if ((unc_q.size() != 0) && (unc_q[0].due <= cycle)) begin
      hly_req_t done;
      done = unc_q.pop_front().req;
      if (done.op == OP_WRITE) begin
        for (int unsigned byte_idx = 0; byte_idx < LINE_BYTES; byte_idx++) begin
          if (done.mask[byte_idx]) begin
            mem[{done.la, 6'd0}+pa_t'(byte_idx)] = done.data[byte_idx*8+:8];
          end
        end
      end
      unc_rsp_valid <= 1'b1;
      unc_rsp.write <= (done.op == OP_WRITE);
      unc_rsp.tag <= done.tag;
      unc_rsp.data <= mem_line(done.la);
      unc_rsp.resp <= ((done.op == OP_READ) && ({done.la, 6'd0} == translate(
          POISON_UNCACHED
      ))) ? SLVERR : OKAY;
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // half picks one of two disjoint address ranges of the window
  function automatic ax_t random_ax(mb_t mb, int half);
    ax_t ax;
    int unsigned bytes;
    int unsigned room;
    ax.id   = HOST_ID_W'($urandom_range(0, 7));
    ax.user = '0;
    ax.size = 3'($urandom_range(0, 5));
    bytes   = 1 << ax.size;
    ax.addr = {mb, 20'd0} + pa_t'(half * SPAN) + pa_t'($urandom_range(0, SPAN - 1));
    case ($urandom_range(
        0, 5
    ))
      0: begin
        ax.burst = FIXED;
        ax.len   = 8'($urandom_range(0, 7));
      end
      1: begin
        ax.burst = WRAP;
        ax.len   = 8'((2 << $urandom_range(0, 3)) - 1);
        ax.addr  = (ax.addr >> ax.size) << ax.size;
      end
      default: begin
        ax.burst = INCR;
        room     = (4096 - int'(ax.addr % 4096)) / bytes;
        if (room == 0) begin
          room = 1;
        end
        ax.len = 8'($urandom_range(0, (room > 64) ? 63 : room - 1));
      end
    endcase
    return ax;
  endfunction

  task automatic wait_idle();
    int unsigned guard;
    guard = 0;
    while ((r_open != 0) || (b_open != 0)) begin
      @(posedge clk);
      guard++;
      if (guard > 50000) begin
        $fatal(1, "no completion: %0d reads and %0d writes open", r_open, b_open);
      end
    end
    repeat (4) @(posedge clk);
  endtask

  function automatic hly_win_t window(mb_t mb, logic cacheable, hly_mode_e mode, logic discard,
                                      ring_t ring);
    hly_win_t win;
    win           = '0;
    win.en        = 1'b1;
    win.cacheable = cacheable;
    win.mode      = mode;
    win.iso       = (mode == MODE_BYPASS);
    win.part      = part_t'(mb);
    win.ring      = ring;
    win.discard   = discard;
    win.base      = mb;
    win.limit     = mb;
    win.remap     = mb + MB_SHIFT;
    return win;
  endfunction

  // Latency probe: times of the AR handshake, request, response and R
  localparam int unsigned AR_TO_REQ = 3;

  longint unsigned t_ar;
  longint unsigned t_req;
  longint unsigned t_rsp;
  longint unsigned t_r;

  task automatic latency_probe();
    ax_t ax;
    ax = '{
        id: 6'd1,
        addr: {MB_CACHED, 20'h00040},
        len: 8'd1,
        size: 3'd5,
        burst: INCR,
        user: 2'd0
    };
    slice_min = 5;
    slice_max = 5;
    t_ar = 0;
    t_req = 0;
    t_rsp = 0;
    t_r = 0;
    issue_read(ax);
    fork
      begin
        @(posedge clk iff (arvalid && arready));
        t_ar = cycle;
      end
      begin
        @(posedge clk iff req_valid);
        t_req = cycle;
      end
      begin
        @(posedge clk iff rsp_valid);
        t_rsp = cycle;
      end
      begin
        @(posedge clk iff rvalid);
        t_r = cycle;
      end
    join
    wait_idle();
    if (t_req != t_ar + AR_TO_REQ) begin
      fail($sformatf("AR handshake to request took %0d cycles, expected %0d", t_req - t_ar, AR_TO_REQ));
    end
    if (t_r != t_rsp + 1) begin
      fail($sformatf("response to RVALID took %0d cycles, expected 1", t_r - t_rsp));
    end
    $display("latency: AR to request %0d cycles, response to RVALID %0d cycle", t_req - t_ar,
             t_r - t_rsp);
  endtask

  // One R beat and one W beat per cycle once a long burst is under way
  longint unsigned beat_cycles[$];

  always @(posedge clk) begin
    if (rst_n && ((rvalid && rready) || (wvalid && wready))) begin
      beat_cycles.push_back(cycle);
    end
  end

  // One address per cycle on each channel
  longint unsigned ar_cycles[$];
  longint unsigned aw_cycles[$];

  always @(posedge clk) begin
    if (rst_n && arvalid && arready) begin
      ar_cycles.push_back(cycle);
    end
    if (rst_n && awvalid && awready) begin
      aw_cycles.push_back(cycle);
    end
  end

  task automatic throughput_probe();
    ax_t ax;
    drive_pct = 100;
    slice_min = 3;
    slice_max = 3;
    ax = '{
        id: 6'd9,
        addr: {MB_CACHED, 20'h06000},
        len: 8'd63,
        size: 3'd5,
        burst: INCR,
        user: 2'd0
    };
    issue_write(ax, 64);
    wait_idle();
    beat_cycles.delete();
    issue_write(ax, 64);
    wait_idle();
    if (beat_cycles[$] - beat_cycles[0] != 63) begin
      fail($sformatf("64 W beats took %0d cycles", beat_cycles[$] - beat_cycles[0] + 1));
    end
    beat_cycles.delete();
    issue_read(ax);
    wait_idle();
    if (beat_cycles[$] - beat_cycles[0] != 63) begin
      fail($sformatf("64 R beats took %0d cycles", beat_cycles[$] - beat_cycles[0] + 1));
    end
    beat_cycles.delete();
    ax = '{
        id: 6'd9,
        addr: {MB_CACHED, 20'h06100},
        len: 8'd31,
        size: 3'd3,
        burst: FIXED,
        user: 2'd0
    };
    issue_read(ax);
    wait_idle();
    if (beat_cycles[$] - beat_cycles[0] != 31) begin
      fail($sformatf("32 FIXED R beats took %0d cycles", beat_cycles[$] - beat_cycles[0] + 1));
    end

    ar_cycles.delete();
    aw_cycles.delete();
    for (int unsigned line = 0; line < 16; line++) begin
      ax = '{
          id: 6'(line),
          addr: {MB_CACHED, 20'h07000 + 20'(line * 64)},
          len: 8'd0,
          size: 3'd5,
          burst: INCR,
          user: 2'd0
      };
      issue_read(ax);
    end
    wait_idle();
    for (int unsigned line = 0; line < 16; line++) begin
      ax = '{
          id: 6'(line),
          addr: {MB_CACHED, 20'h08000 + 20'(line * 64)},
          len: 8'd0,
          size: 3'd5,
          burst: INCR,
          user: 2'd0
      };
      issue_write(ax, 1);
    end
    wait_idle();
    if ((ar_cycles.size() != 16) || (ar_cycles[$] - ar_cycles[0] != 15)) begin
      fail($sformatf("16 ARs took %0d cycles", ar_cycles[$] - ar_cycles[0] + 1));
    end
    if ((aw_cycles.size() != 16) || (aw_cycles[$] - aw_cycles[0] != 15)) begin
      fail($sformatf("16 AWs took %0d cycles", aw_cycles[$] - aw_cycles[0] + 1));
    end
    $display("throughput: 64 W beats, 64 R beats, 32 FIXED R beats, 16 ARs and 16 AWs, each in consecutive cycles");
    drive_pct = 85;
  endtask

  task automatic directed();
    ax_t ax;

    // Whole-line read in a discard window consumes, part of a line does not
    ax = '{
        id: 6'd2,
        addr: {MB_DISCARD, 20'h00100},
        len: 8'd1,
        size: 3'd5,
        burst: INCR,
        user: 2'd0
    };
    issue_read(ax);
    ax = '{
        id: 6'd2,
        addr: {MB_DISCARD, 20'h00200},
        len: 8'd0,
        size: 3'd5,
        burst: INCR,
        user: 2'd0
    };
    issue_read(ax);
    ax = '{
        id: 6'd2,
        addr: {MB_OVERWRITE, 20'h00100},
        len: 8'd1,
        size: 3'd5,
        burst: INCR,
        user: 2'd0
    };
    issue_read(ax);
    wait_idle();
    if (consume_count != 1) begin
      fail($sformatf("%0d consume requests, expected 1", consume_count));
    end
    if (last_op[translate({MB_DISCARD, 20'h00100})>>6] != OP_CONSUME) begin
      fail($sformatf("whole-line discard read was not a consume"));
    end
    if (last_op[translate({MB_DISCARD, 20'h00200})>>6] != OP_READ) begin
      fail($sformatf("partial discard read was not a plain read"));
    end
    if (last_op[translate({MB_OVERWRITE, 20'h00100})>>6] != OP_READ) begin
      fail($sformatf("whole-line read under an overwrite ring was not a plain read"));
    end

    // AxUSER overrides the window's non-temporal default
    ax = '{
        id: 6'd3,
        addr: {MB_CACHED, 20'h02000},
        len: 8'd0,
        size: 3'd5,
        burst: INCR,
        user: 2'd2
    };
    issue_read(ax);
    ax = '{
        id: 6'd3,
        addr: {MB_CACHED, 20'h02040},
        len: 8'd0,
        size: 3'd5,
        burst: INCR,
        user: 2'd0
    };
    issue_read(ax);
    wait_idle();
    if (!last_nt[translate(
            {MB_CACHED, 20'h02000}
        )>>6] || last_nt[translate(
            {MB_CACHED, 20'h02040}
        )>>6]) begin
      fail($sformatf("non-temporal hint not taken from AxUSER"));
    end

    // Early and late WLAST
    ax = '{
        id: 6'd4,
        addr: {MB_CACHED, 20'h03000},
        len: 8'd3,
        size: 3'd5,
        burst: INCR,
        user: 2'd0
    };
    issue_write(ax, 2);
    ax = '{
        id: 6'd4,
        addr: {MB_CACHED, 20'h03100},
        len: 8'd1,
        size: 3'd5,
        burst: INCR,
        user: 2'd0
    };
    issue_write(ax, 4);
    ax = '{
        id: 6'd5,
        addr: {MB_UNCACHED, 20'h03000},
        len: 8'd3,
        size: 3'd4,
        burst: INCR,
        user: 2'd0
    };
    issue_write(ax, 3);
    wait_idle();
    ax = '{
        id: 6'd4,
        addr: {MB_CACHED, 20'h03000},
        len: 8'd15,
        size: 3'd5,
        burst: INCR,
        user: 2'd0
    };
    issue_read(ax);
    ax = '{
        id: 6'd5,
        addr: {MB_UNCACHED, 20'h03000},
        len: 8'd3,
        size: 3'd4,
        burst: INCR,
        user: 2'd0
    };
    issue_read(ax);
    wait_idle();

    // Refused bursts and a missing window
    ax = '{
        id: 6'd6,
        addr: {MB_NONE, 20'h00000},
        len: 8'd3,
        size: 3'd5,
        burst: INCR,
        user: 2'd0
    };
    issue_read(ax);
    issue_write(ax, 4);
    ax = '{
        id: 6'd6,
        addr: {MB_CACHED, 20'h00FC0},
        len: 8'd3,
        size: 3'd5,
        burst: INCR,
        user: 2'd0
    };
    issue_read(ax);
    issue_write(ax, 4);
    ax = '{
        id: 6'd6,
        addr: {MB_CACHED, 20'h00010},
        len: 8'd2,
        size: 3'd4,
        burst: WRAP,
        user: 2'd0
    };
    issue_read(ax);
    issue_write(ax, 2);
    ax = '{
        id: 6'd6,
        addr: {MB_CACHED, 20'h00000},
        len: 8'd0,
        size: 3'd6,
        burst: INCR,
        user: 2'd0
    };
    issue_read(ax);
    issue_write(ax, 1);
    wait_idle();
  endtask

  task automatic commit_hold();
    ax_t ax;
    int unsigned reqs_before;
    int unsigned saw_busy;

    // Window 0 is changed and the commit is pending: its reads wait at the port
    commit_pending <= 1'b1;
    win_changed <= 16'h0001;
    slice_min = 20;
    slice_max = 40;
    ax = '{
        id: 6'd7,
        addr: {MB_UNCACHED, 20'h05000},
        len: 8'd3,
        size: 3'd5,
        burst: INCR,
        user: 2'd0
    };
    issue_read(ax);
    ax = '{
        id: 6'd7,
        addr: {MB_CACHED, 20'h05000},
        len: 8'd3,
        size: 3'd5,
        burst: INCR,
        user: 2'd0
    };
    issue_read(ax);
    ax = '{
        id: 6'd8,
        addr: {MB_CACHED, 20'h05100},
        len: 8'd0,
        size: 3'd5,
        burst: INCR,
        user: 2'd0
    };
    issue_write(ax, 1);
    repeat (200) @(posedge clk);
    if (r_open != 1) begin
      fail($sformatf("%0d reads open under the hold, expected 1", r_open));
    end
    if (b_open != 1) begin
      fail($sformatf("%0d writes open under the hold, expected 1", b_open));
    end
    if (win_busy[0]) begin
      fail($sformatf("window 0 busy while its transactions are held"));
    end
    commit_pending <= 1'b0;
    win_changed    <= '0;
    saw_busy       = 0;
    while ((r_open != 0) || (b_open != 0)) begin
      @(posedge clk);
      if (win_busy[0]) begin
        saw_busy++;
      end
    end
    if (saw_busy == 0) begin
      fail($sformatf("window 0 never busy while its transactions were in flight"));
    end
    wait_idle();

    // Back-to-back reads of window 2 leave window 0 idle, so they cannot hold a commit off
    commit_pending <= 1'b1;
    win_changed    <= 16'h0001;
    drive_pct      = 100;
    slice_min      = 1;
    slice_max      = 1;
    for (int unsigned line = 0; line < 48; line++) begin
      ax = '{
          id: 6'(line % 8),
          addr: {MB_BYPASS, 20'h05000 + 20'(line * 64)},
          len: 8'd0,
          size: 3'd5,
          burst: INCR,
          user: 2'd0
      };
      issue_read(ax);
    end
    saw_busy = 0;
    while (r_open != 0) begin
      @(posedge clk);
      if (win_busy[0]) begin
        saw_busy++;
      end
    end
    if (saw_busy != 0) begin
      fail($sformatf("window 0 busy in %0d cycles while only window 2 was read", saw_busy));
    end
    commit_pending <= 1'b0;
    win_changed    <= '0;
    drive_pct      = 85;
    wait_idle();
  endtask

  function automatic int wlast_beats(ax_t ax);
    int beats;
    beats = int'(ax.len) + 1;
    if ($urandom_range(0, 15) == 0) begin
      beats = (beats > 1) ? beats - 1 : beats + 1;
    end
    return beats;
  endfunction

  // Each round writes one range, then reads it back while writing the other
  task automatic random_rounds();
    ax_t ax;
    mb_t mbs  [4];
    int  half;
    mbs = '{MB_CACHED, MB_UNCACHED, MB_BYPASS, MB_CACHED};
    slice_min = 1;
    slice_max = 30;
    for (int round = 0; round < ROUNDS; round++) begin
      half      = round % 2;
      ready_pct = (round % 3 == 0) ? 100 : 70;
      for (int n = 0; n < PER_ROUND; n++) begin
        ax = random_ax(mbs[$urandom_range(0, 3)], half);
        issue_write(ax, wlast_beats(ax));
      end
      wait_idle();
      for (int n = 0; n < 2 * PER_ROUND; n++) begin
        issue_read(random_ax(mbs[$urandom_range(0, 3)], half));
        if (n % 2 == 0) begin
          ax = random_ax(mbs[$urandom_range(0, 3)], 1 - half);
          issue_write(ax, wlast_beats(ax));
        end
      end
      wait_idle();
    end
  endtask

  initial begin
    mb_t mbs[5];
    rst_n              = 1'b0;
    failures           = 0;
    interleaved        = 0;
    in_read            = '0;
    line_open          = 1'b0;
    line_id            = '0;
    enable             = 1'b0;
    cycle              = 0;
    commit_pending     = 1'b0;
    win_changed        = '0;
    win_active         = '0;
    cfg                = '0;
    ready_pct          = 100;
    drive_pct          = 85;
    slice_min          = 1;
    slice_max          = 8;
    arvalid            = 1'b0;
    awvalid            = 1'b0;
    wvalid             = 1'b0;
    rready             = 1'b1;
    bready             = 1'b1;
    req_ready          = 1'b1;
    unc_ready          = 1'b1;
    rsp_valid          = 1'b0;
    unc_rsp_valid      = 1'b0;
    ar_fire            = 1'b0;
    aw_fire            = 1'b0;
    w_fire             = 1'b0;
    w_in_txn           = 1'b0;
    w_active           = 1'b0;

    win_active[0]      = window(MB_CACHED, 1'b1, MODE_NORMAL, 1'b0, 3'd0);
    win_active[1]      = window(MB_UNCACHED, 1'b0, MODE_NORMAL, 1'b0, 3'd0);
    win_active[2]      = window(MB_BYPASS, 1'b1, MODE_BYPASS, 1'b0, 3'd0);
    win_active[3]      = window(MB_DISCARD, 1'b1, MODE_RING, 1'b1, 3'd1);
    win_active[4]      = window(MB_OVERWRITE, 1'b1, MODE_NORMAL, 1'b1, 3'd2);
    win_shadow         = win_active;
    cfg.ring_overwrite = 8'b0000_0100;
    mbs                = '{MB_CACHED, MB_UNCACHED, MB_BYPASS, MB_DISCARD, MB_OVERWRITE};

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    if (arready || awready || wready) begin
      fail($sformatf("ready before the port is enabled"));
    end
    enable <= 1'b1;
    repeat (2) @(posedge clk);

    latency_probe();
    throughput_probe();
    directed();
    commit_hold();
    random_rounds();

    if (exp_err.size() != 0) begin
      fail($sformatf("%0d expected error reports missing", exp_err.size()));
    end
    if ((stream_r.size() != 0) || (stream_w.size() != 0)) begin
      fail($sformatf("%0d read and %0d write pieces never sent", stream_r.size(), stream_w.size()));
    end
    if (win_busy != '0) begin
      fail($sformatf("windows busy after every transaction completed: %h", win_busy));
    end
    $display("host port smoke: %0d R beats, %0d uncached pieces, %0d error reports, %0d cycles",
             beats_seen, pieces, errors_seen, cycle);
    $display("%0d R beats came while a read of another ID was part sent", interleaved);
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d checks failed", failures);
    end
    $finish;
  end

endmodule
