// ============================================================================
// hly_bfm_tb.sv : self-test of the memory and APB BFMs
// ============================================================================

module hly_bfm_tb;
  import hly_mem_img_pkg::*;

  localparam int unsigned ID_W = 7;
  localparam int unsigned DATA_W = 512;
  localparam int unsigned BYTES = DATA_W / 8;
  localparam int unsigned LATENCY = 54;
  localparam longint unsigned WATCHDOG = 400_000;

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

  // ==========================================================================
  // Memory BFM
  // ==========================================================================

  logic              awvalid = 1'b0;
  logic              awready;
  logic [  ID_W-1:0] awid = '0;
  logic [      39:0] awaddr = '0;
  logic [       7:0] awlen = '0;
  logic [       2:0] awsize = '0;
  logic [       1:0] awburst = '0;
  logic              wvalid = 1'b0;
  logic              wready;
  logic [DATA_W-1:0] wdata = '0;
  logic [ BYTES-1:0] wstrb = '0;
  logic              wlast = 1'b0;
  logic              bvalid;
  logic              bready = 1'b1;
  logic [  ID_W-1:0] bid;
  logic [       1:0] bresp;
  logic              arvalid = 1'b0;
  logic              arready;
  logic [  ID_W-1:0] arid = '0;
  logic [      39:0] araddr = '0;
  logic [       7:0] arlen = '0;
  logic [       2:0] arsize = '0;
  logic [       1:0] arburst = '0;
  logic              rvalid;
  logic              rready = 1'b1;
  logic [  ID_W-1:0] rid;
  logic [DATA_W-1:0] rdata;
  logic [       1:0] rresp;
  logic              rlast;

  hly_mem_bfm #(
      .ID_W   (ID_W),
      .DATA_W (DATA_W),
      .LATENCY(LATENCY),
      .PORT   (0)
  ) u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(awvalid),
      .o_awready(awready),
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
  // APB BFM and a small completer
  // ==========================================================================

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;

  hly_apb_bfm u_apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_pready (pready),
      .i_prdata (prdata),
      .i_pslverr(pslverr)
  );

  // Four registers at 0x0 to 0xC, two wait states at 0x8, PSLVERR above
  logic [31:0] apb_regs[4];
  int unsigned apb_wait;

  always_comb begin
    pready  = psel && penable && (paddr[3:2] != 2'd2 || paddr >= 16'h10 || apb_wait == 2);
    prdata  = (paddr < 16'h10) ? apb_regs[paddr[3:2]] : 32'd0;
    pslverr = pready && paddr >= 16'h10;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      apb_wait <= 0;
      foreach (apb_regs[i]) apb_regs[i] <= '0;
    end else begin
      apb_wait <= (psel && penable && !pready) ? apb_wait + 1 : 0;
      if (psel && penable && pready && pwrite && paddr < 16'h10) begin
        for (int b = 0; b < 4; b++) begin
          if (pstrb[b]) apb_regs[paddr[3:2]][8*b+:8] <= pwdata[8*b+:8];
        end
      end
    end
  end

  // ==========================================================================
  // Manager side: channel drivers and monitors
  // ==========================================================================

  typedef struct {
    logic [ID_W-1:0] id;
    logic [39:0]     addr;
    logic [7:0]      len;
    logic [2:0]      size;
    logic [1:0]      burst;
  } req_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [BYTES-1:0]  strb;
    logic              last;
  } wbeat_t;

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [DATA_W-1:0] data;
    logic [1:0]        resp;
    logic              last;
    longint unsigned   cycle;
  } rbeat_t;

  typedef struct {
    logic [ID_W-1:0] id;
    logic [1:0]      resp;
    longint unsigned cycle;
  } bresp_t;

  req_t ar_queue[$];
  req_t aw_queue[$];
  wbeat_t w_queue[$];
  rbeat_t r_seen[$];
  bresp_t b_seen[$];
  longint unsigned ar_cycles[$];
  longint unsigned w_last_cycles[$];
  int rready_rate = 100;
  int bready_rate = 100;

  always @(posedge clk) begin
    if (arvalid && arready) begin
      ar_cycles.push_back(cycle);
      void'(ar_queue.pop_front());
    end
    if (awvalid && awready) void'(aw_queue.pop_front());
    if (wvalid && wready) begin
      if (wlast) w_last_cycles.push_back(cycle);
      void'(w_queue.pop_front());
    end
    if (rvalid && rready) r_seen.push_back('{rid, rdata, rresp, rlast, cycle});
    if (bvalid && bready) b_seen.push_back('{bid, bresp, cycle});

    arvalid <= ar_queue.size() != 0;
    if (ar_queue.size() != 0) begin
      arid    <= ar_queue[0].id;
      araddr  <= ar_queue[0].addr;
      arlen   <= ar_queue[0].len;
      arsize  <= ar_queue[0].size;
      arburst <= ar_queue[0].burst;
    end
    awvalid <= aw_queue.size() != 0;
    if (aw_queue.size() != 0) begin
      awid    <= aw_queue[0].id;
      awaddr  <= aw_queue[0].addr;
      awlen   <= aw_queue[0].len;
      awsize  <= aw_queue[0].size;
      awburst <= aw_queue[0].burst;
    end
    wvalid <= w_queue.size() != 0;
    if (w_queue.size() != 0) begin
      wdata <= w_queue[0].data;
      wstrb <= w_queue[0].strb;
      wlast <= w_queue[0].last;
    end
    rready <= $urandom_range(99) < rready_rate;
    bready <= $urandom_range(99) < bready_rate;
  end

  // ==========================================================================
  // Reference image and burst arithmetic of the testbench
  // ==========================================================================

  logic [7:0] ref_image[logic [39:0]];

  function automatic logic [7:0] ref_byte(logic [39:0] addr);
    return ref_image.exists(addr) ? ref_image[addr] : mem_fill_byte(addr);
  endfunction

  // Address of beat n, stepping one transfer at a time from the start
  function automatic logic [39:0] ref_beat_addr(req_t req, int n);
    longint unsigned nbytes = 64'd1 << req.size;
    longint unsigned addr = req.addr;
    longint unsigned span = nbytes * (req.len + 1);
    longint unsigned low = (req.addr / span) * span;
    if (req.burst == 2'd0) return req.addr;
    for (int beat = 0; beat < n; beat++) begin
      addr = (addr / nbytes) * nbytes + nbytes;
      if (req.burst == 2'd2 && addr == low + span) addr = low;
    end
    return addr[39:0];
  endfunction

  function automatic void check(bit cond, string what);
    if (!cond) begin
      errors++;
      $error("check failed: %s", what);
    end
  endfunction

  // Waits end at the falling edge, so that a test never changes a setting of
  // the memory BFM at an edge where the BFM reads it.
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_idle();
    int guard = 0;
    while (ar_queue.size() + aw_queue.size() + w_queue.size() != 0 ||
           u_mem.get_rd_outstanding() + u_mem.get_wr_outstanding() != 0) begin
      @(negedge clk);
      guard++;
      if (guard > 100_000) $fatal(1, "BFM did not drain");
    end
    wait_cycles(4);
  endtask

  // Queue one write with its beats, and update the reference when it is meant to land
  task automatic queue_write(req_t req, bit expect_ok);
    wbeat_t beat;
    logic [39:0] addr;
    int unsigned nbytes = 1 << req.size;
    int unsigned lane;
    aw_queue.push_back(req);
    for (int n = 0; n <= req.len; n++) begin
      addr = ref_beat_addr(req, n);
      beat.data = '0;
      for (int w = 0; w < DATA_W / 32; w++) beat.data[32*w+:32] = $urandom;
      beat.strb = '0;
      for (logic [39:0] a = addr; a < (addr / nbytes) * nbytes + nbytes; a++) begin
        lane = a % BYTES;
        beat.strb[lane] = $urandom_range(3) != 0;
        if (beat.strb[lane] && expect_ok) ref_image[a] = beat.data[8*lane+:8];
      end
      beat.last = (n == req.len);
      w_queue.push_back(beat);
    end
  endtask

  function automatic req_t random_req(logic [39:0] base, int span_kib);
    req_t req;
    int unsigned nbytes;
    req.id    = ID_W'($urandom_range(7));
    req.size  = 3'($urandom_range(6));
    req.burst = 2'($urandom_range(2));
    nbytes    = 1 << req.size;
    if (req.burst == 2'd2) begin
      req.len  = 8'(2 ** $urandom_range(1, 4) - 1);
      req.addr = base + 40'($urandom_range(span_kib * 1024 - 1)) & ~40'(nbytes - 1);
    end else begin
      req.len  = 8'($urandom_range(7));
      req.addr = base + 40'($urandom_range(span_kib * 1024 - 1));
      // Keep INCR inside its 4 KiB page
      if (req.burst == 2'd1 && ((req.addr % 4096) / nbytes + req.len + 1) * nbytes > 4096) begin
        req.addr = (req.addr / 4096) * 4096;
      end
    end
    return req;
  endfunction

  // Compare the bytes of a read's transfers with the reference
  function automatic void check_read_beats(req_t req, rbeat_t beats[$], logic [1:0] resp);
    logic [39:0] addr;
    int unsigned nbytes = 1 << req.size;
    int unsigned lane;
    check(beats.size() == req.len + 1, $sformatf(
          "read at 0x%0h: %0d beats for len %0d", req.addr, beats.size(), req.len));
    foreach (beats[n]) begin
      check(beats[n].resp == resp, $sformatf(
            "read at 0x%0h beat %0d: resp %0d, expected %0d", req.addr, n, beats[n].resp, resp));
      check(beats[n].last == (n == req.len), $sformatf(
            "read at 0x%0h beat %0d: RLAST %0b", req.addr, n, beats[n].last));
      if (resp != 2'd0) continue;
      addr = ref_beat_addr(req, n);
      for (logic [39:0] a = addr; a < (addr / nbytes) * nbytes + nbytes; a++) begin
        lane = a % BYTES;
        if (beats[n].data[8*lane+:8] != ref_byte(a)) begin
          check(1'b0, $sformatf(
                "read at 0x%0h beat %0d byte 0x%0h: 0x%02h, expected 0x%02h",
                req.addr,
                n,
                a,
                beats[n].data[8*lane+:8],
                ref_byte(
                    a
                )
                ));
        end
      end
    end
  endfunction

  // Split the R beats seen so far into bursts of each ID, in arrival order
  function automatic void split_by_id(ref rbeat_t beats[$], ref rbeat_t per_id[int][$][$]);
    rbeat_t current[int][$];
    foreach (beats[i]) begin
      current[int'(beats[i].id)].push_back(beats[i]);
      if (beats[i].last) begin
        per_id[int'(beats[i].id)].push_back(current[int'(beats[i].id)]);
        current.delete(int'(beats[i].id));
      end
    end
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_apb();
    logic [31:0] data;
    logic err;
    u_apb.write(16'h0004, 32'hA5A5_1234, err);
    check(err == 1'b0, "APB write 0x4 answered PSLVERR");
    u_apb.read(16'h0004, data, err);
    check(err == 1'b0 && data == 32'hA5A5_1234, $sformatf("APB read 0x4: 0x%08h err %0b", data, err
          ));
    check(u_apb.last_waits == 0, "APB read 0x4 had wait states");
    u_apb.write_strb(16'h0004, 32'hFFFF_FFFF, 4'b0100, err);
    u_apb.read(16'h0004, data, err);
    check(data == 32'hA5FF_1234, $sformatf("APB strobed write: 0x%08h", data));
    u_apb.write(16'h0008, 32'h0000_0077, err);
    u_apb.read(16'h0008, data, err);
    check(data == 32'h77 && u_apb.last_waits == 2, $sformatf(
          "APB read 0x8 with waits: 0x%08h after %0d waits", data, u_apb.last_waits));
    u_apb.write(16'h0040, 32'h1, err);
    check(err == 1'b1, "APB write 0x40 not answered PSLVERR");
    u_apb.read(16'h0100, data, err);
    check(err == 1'b1, "APB read 0x100 not answered PSLVERR");
  endtask

  // Full-width write then read, with exact latency and no backpressure
  task automatic test_latency();
    req_t req;
    int   first;
    req = '{id: 7'h11, addr: 40'h00_0000_1000, len: 8'd3, size: 3'd6, burst: 2'd1};
    w_last_cycles.delete();
    b_seen.delete();
    queue_write(req, 1'b1);
    wait_idle();
    check(b_seen.size() == 1 && b_seen[0].resp == 2'd0 && b_seen[0].id == req.id,
          "full write: one OKAY B");
    check(b_seen[0].cycle - w_last_cycles[0] == LATENCY, $sformatf(
          "B latency %0d, expected %0d", b_seen[0].cycle - w_last_cycles[0], LATENCY));
    for (int a = 0; a < 256; a++) begin
      check(mem_read_byte(40'h1000 + 40'(a)) == ref_byte(40'h1000 + 40'(a)), $sformatf(
            "image byte 0x%0h after write", 40'h1000 + a));
    end

    r_seen.delete();
    ar_cycles.delete();
    ar_queue.push_back(req);
    wait_idle();
    check_read_beats(req, r_seen, 2'd0);
    check(r_seen[0].cycle - ar_cycles[0] == LATENCY, $sformatf(
          "R latency %0d, expected %0d", r_seen[0].cycle - ar_cycles[0], LATENCY));
    for (int n = 1; n < r_seen.size(); n++) begin
      check(r_seen[n].cycle == r_seen[n-1].cycle + 1, "R beats not back to back");
    end

    // Unwritten memory returns the fill rule
    req = '{id: 7'h3, addr: 40'h12_3456_7800, len: 8'd0, size: 3'd6, burst: 2'd1};
    r_seen.delete();
    ar_queue.push_back(req);
    wait_idle();
    check_read_beats(req, r_seen, 2'd0);
    first = 0;
    for (int lane = 1; lane < 64; lane++) begin
      if (r_seen[0].data[8*lane+:8] != r_seen[0].data[7:0]) first = 1;
    end
    check(first == 1, "fill pattern is flat across a line");
  endtask

  // Error ranges, error rate and holds
  task automatic test_errors_holds();
    req_t req;
    logic [7:0] old_byte;
    int slverr;
    u_mem.set_rd_err_range(40'h3000, 40'h303F, 2'd2);
    u_mem.set_wr_err_range(40'h4000, 40'h40FF, 2'd3);
    req = '{id: 7'h1, addr: 40'h3000, len: 8'd0, size: 3'd6, burst: 2'd1};
    r_seen.delete();
    ar_queue.push_back(req);
    wait_idle();
    check_read_beats(req, r_seen, 2'd2);
    req = '{id: 7'h1, addr: 40'h2FC0, len: 8'd1, size: 3'd5, burst: 2'd1};
    r_seen.delete();
    ar_queue.push_back(req);
    wait_idle();
    check_read_beats(req, r_seen, 2'd0);
    req = '{id: 7'h1, addr: 40'h3020, len: 8'd1, size: 3'd5, burst: 2'd1};
    r_seen.delete();
    ar_queue.push_back(req);
    wait_idle();
    check_read_beats(req, r_seen, 2'd2);
    req = '{id: 7'h1, addr: 40'h3040, len: 8'd1, size: 3'd6, burst: 2'd1};
    r_seen.delete();
    ar_queue.push_back(req);
    wait_idle();
    check_read_beats(req, r_seen, 2'd0);

    old_byte = mem_read_byte(40'h40F0);
    req = '{id: 7'h2, addr: 40'h40C0, len: 8'd0, size: 3'd6, burst: 2'd1};
    b_seen.delete();
    queue_write(req, 1'b0);
    wait_idle();
    check(b_seen.size() == 1 && b_seen[0].resp == 2'd3, "write in error range: DECERR");
    check(mem_read_byte(40'h40F0) == old_byte, "write answered DECERR changed the image");
    u_mem.clear_err_ranges();

    u_mem.set_err_rate(50, 2'd2);
    r_seen.delete();
    for (int i = 0; i < 40; i++) begin
      ar_queue.push_back('{id: 7'h5, addr: 40'h8000 + 40'(64 * i), len: 8'd0, size: 3'd6,
                         burst: 2'd1});
    end
    wait_idle();
    slverr = 0;
    foreach (r_seen[i]) if (r_seen[i].resp == 2'd2) slverr++;
    check(slverr > 5 && slverr < 35, $sformatf("error rate 50%%: %0d of 40 failed", slverr));
    u_mem.set_err_rate(0, 2'd0);

    // A held read stays in flight and holds its ID, other IDs pass
    u_mem.set_rd_hold_range(40'h9000, 40'h903F);
    r_seen.delete();
    ar_queue.push_back('{id: 7'h9, addr: 40'h9000, len: 8'd0, size: 3'd6, burst: 2'd1});
    ar_queue.push_back('{id: 7'h9, addr: 40'hA000, len: 8'd0, size: 3'd6, burst: 2'd1});
    ar_queue.push_back('{id: 7'hA, addr: 40'hB000, len: 8'd0, size: 3'd6, burst: 2'd1});
    wait_cycles(300);
    check(r_seen.size() == 1 && r_seen[0].id == 7'hA, "hold: only the other ID returned");
    check(u_mem.get_rd_outstanding() == 2, "hold: two reads still in flight");
    u_mem.clear_holds();
    wait_idle();
    check(r_seen.size() == 3 && r_seen[1].data[7:0] == mem_read_byte(40'h9000
          ) && r_seen[2].data[7:0] == mem_read_byte(40'hA000), "hold: same-ID order after release");

    u_mem.set_wr_hold(1'b1);
    b_seen.delete();
    queue_write('{id: 7'h4, addr: 40'hC000, len: 8'd0, size: 3'd6, burst: 2'd1}, 1'b1);
    wait_cycles(300);
    check(b_seen.size() == 0 && u_mem.get_wr_outstanding() == 1, "write hold: B returned");
    u_mem.set_wr_hold(1'b0);
    wait_idle();
    check(b_seen.size() == 1, "write hold: no B after release");
  endtask

  // 128 reads and 128 writes in flight while R and B are stalled
  task automatic test_outstanding();
    rready_rate = 0;
    bready_rate = 0;
    for (int i = 0; i < 128; i++) begin
      ar_queue.push_back('{id: ID_W'(i), addr: 40'h10_0000 + 40'(64 * i), len: 8'd0, size: 3'd6,
                         burst: 2'd1});
      queue_write(
          '{id: ID_W'(i), addr: 40'h20_0000 + 40'(64 * i), len: 8'd0, size: 3'd6, burst: 2'd1},
          1'b1);
    end
    wait_cycles(600);
    check(ar_queue.size() == 0 && aw_queue.size() == 0 && w_queue.size() == 0,
          "128 reads and writes not all accepted");
    check(u_mem.get_rd_outstanding() == 128 && u_mem.get_wr_outstanding() == 128, $sformatf(
          "in flight: %0d reads, %0d writes", u_mem.get_rd_outstanding(), u_mem.get_wr_outstanding()
          ));
    rready_rate = 100;
    bready_rate = 100;
    wait_idle();
  endtask

  // W data ahead of its AW
  task automatic test_w_first();
    req_t req;
    req = '{id: 7'h6, addr: 40'h30_0000, len: 8'd1, size: 3'd6, burst: 2'd1};
    queue_write(req, 1'b1);
    aw_queue.delete();
    wait_cycles(20);
    check(w_queue.size() == 0, "W beats ahead of AW not taken");
    aw_queue.push_back(req);
    wait_idle();
    for (int a = 0; a < 128; a++) begin
      check(mem_read_byte(40'h30_0000 + 40'(a)) == ref_byte(40'h30_0000 + 40'(a)),
            "W before AW: image differs");
    end
  endtask

  // Random bursts under backpressure, then reads compared with the reference
  task automatic test_random();
    req_t writes[$];
    req_t reads[$];
    req_t per_id_req[int][$];
    rbeat_t per_id_beats[int][$][$];
    int reordered;
    longint unsigned reads_before = u_mem.get_rd_count();
    longint unsigned writes_before = u_mem.get_wr_count();
    u_mem.set_ready_rate(60);
    u_mem.set_latency_jitter(40);
    rready_rate = 70;
    bready_rate = 70;
    b_seen.delete();
    for (int i = 0; i < 300; i++) begin
      writes.push_back(random_req(40'hAB_0000_0000, 16));
      queue_write(writes[i], 1'b1);
    end
    wait_idle();
    check(b_seen.size() == 300, $sformatf("random writes: %0d B of 300", b_seen.size()));
    foreach (b_seen[i]) check(b_seen[i].resp == 2'd0, "random write not OKAY");

    r_seen.delete();
    for (int i = 0; i < 400; i++) begin
      reads.push_back(random_req(40'hAB_0000_0000, 16));
      per_id_req[int'(reads[i].id)].push_back(reads[i]);
      ar_queue.push_back(reads[i]);
    end
    wait_idle();
    split_by_id(r_seen, per_id_beats);
    foreach (per_id_req[id]) begin
      check(per_id_beats[id].size() == per_id_req[id].size(), $sformatf(
            "ID %0d: %0d reads returned of %0d", id, per_id_beats[id].size(), per_id_req[id].size()
            ));
      for (int k = 0; k < per_id_req[id].size() && k < per_id_beats[id].size(); k++) begin
        check_read_beats(per_id_req[id][k], per_id_beats[id][k], 2'd0);
      end
    end

    // Reads of different IDs overtook each other at least once
    reordered = 0;
    begin
      int burst_index = 0;
      foreach (r_seen[i]) begin
        if (r_seen[i].last) begin
          if (r_seen[i].id != reads[burst_index].id) reordered++;
          burst_index++;
        end
      end
    end
    check(reordered > 0, "no reordering across IDs");
    check(u_mem.get_rd_count() - reads_before == 400 && u_mem.get_wr_count() - writes_before == 300,
          $sformatf(
          "counters: %0d reads, %0d writes",
          u_mem.get_rd_count() - reads_before,
          u_mem.get_wr_count() - writes_before
          ));
    $display("random: %0d bursts returned out of AR order", reordered);
    u_mem.set_ready_rate(100);
    u_mem.set_latency_jitter(0);
    rready_rate = 100;
    bready_rate = 100;
  endtask

  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    test_apb();
    test_latency();
    test_errors_holds();
    test_outstanding();
    test_w_first();
    test_random();
    u_mem.print_stats();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
