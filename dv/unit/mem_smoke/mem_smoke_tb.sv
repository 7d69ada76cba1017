// ============================================================================
// mem_smoke_tb.sv : memory port smoke testbench on the memory model
// ============================================================================

module mem_smoke_tb;
  import hly_pkg::*;
  import hly_mem_img_pkg::*;

  localparam int unsigned NS = 4;
  localparam int unsigned PORT_ID = 0;
  localparam int unsigned READS = 250;
  localparam int unsigned WRITES = 250;
  localparam int unsigned FULL_LINES = 256;
  // One line a cycle, an eighth for arbitration, and two memory latencies
  localparam int unsigned FULL_LIMIT = NS * FULL_LINES * 9 / 8 + 2 * 54;
  localparam int unsigned PIECES = 150;
  localparam int unsigned WR_BLOCKS = 48;
  localparam int unsigned ERR_BLOCKS = 8;
  localparam int unsigned UNC_LINES = 8;
  localparam int unsigned WATCHDOG = 200000;

  // Line regions: reads, write-backs (the top blocks fail), uncached streams
  localparam la_t RD_BASE = 34'h0_0100_0000;
  localparam la_t RD_ERR_LO = RD_BASE + 34'd3000;
  localparam la_t RD_ERR_HI = RD_BASE + 34'd3099;
  localparam la_t WR_BASE = 34'h0_0200_0000;
  localparam la_t FULL_WR_BASE = 34'h0_0300_0000;
  localparam la_t WR_ERR_LO = WR_BASE + 34'((WR_BLOCKS - ERR_BLOCKS) * 4);
  localparam pa_t UNC_BASE = 40'h30_0000_0000;

  // ==========================================================================
  // Clock, reset, unit and memory model
  // ==========================================================================

  logic                           clk;
  logic                           rst_n;
  hly_cfg_t                       cfg;

  logic         [         NS-1:0] rd_valid;
  hly_mem_rd_t  [         NS-1:0] rd;
  logic         [         NS-1:0] rd_ready;
  logic         [         NS-1:0] fill_valid;
  hly_fill_t    [         NS-1:0] fill;
  logic         [         NS-1:0] wr_valid;
  hly_mem_wr_t  [         NS-1:0] wr;
  logic         [         NS-1:0] wr_ready;
  logic         [         NS-1:0] ack_valid;
  hly_wr_ack_t  [         NS-1:0] ack;
  logic         [UNC_STREAMS-1:0] unc_valid;
  hly_unc_req_t [UNC_STREAMS-1:0] unc;
  logic         [UNC_STREAMS-1:0] unc_ready;
  logic         [UNC_STREAMS-1:0] unc_rsp_valid;
  hly_unc_rsp_t [UNC_STREAMS-1:0] unc_rsp;

  logic                           awvalid;
  logic                           awready;
  logic         [   MEM_ID_W-1:0] awid;
  pa_t                            awaddr;
  logic         [            7:0] awlen;
  logic         [            2:0] awsize;
  logic         [            1:0] awburst;
  logic                           wvalid;
  logic                           wready;
  line_t                          wdata;
  mask_t                          wstrb;
  logic                           wlast;
  logic                           bvalid;
  logic                           bready;
  logic         [   MEM_ID_W-1:0] bid;
  logic         [            1:0] bresp;
  logic                           arvalid;
  logic                           arready;
  logic         [   MEM_ID_W-1:0] arid;
  pa_t                            araddr;
  logic         [            7:0] arlen;
  logic         [            2:0] arsize;
  logic         [            1:0] arburst;
  logic                           rvalid;
  logic                           rready;
  logic         [   MEM_ID_W-1:0] rid;
  line_t                          rdata;
  logic         [            1:0] rresp;
  logic                           rlast;
  logic                           err_valid;
  hly_err_t                       err;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  hly_mem_port #(
      .PORT_ID(PORT_ID),
      .NS     (NS)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (mem_cfg(cfg)),
      .i_commit_pending(1'b0),
      .i_rd_valid     (rd_valid),
      .i_rd           (rd),
      .o_rd_ready     (rd_ready),
      .o_fill_valid   (fill_valid),
      .o_fill         (fill),
      .i_wr_valid     (wr_valid),
      .i_wr           (wr),
      .o_wr_ready     (wr_ready),
      .o_wr_ack_valid (ack_valid),
      .o_wr_ack       (ack),
      .i_unc_valid    (unc_valid),
      .i_unc          (unc),
      .o_unc_ready    (unc_ready),
      .o_unc_rsp_valid(unc_rsp_valid),
      .o_unc_rsp      (unc_rsp),
      .o_bw_vec       (),
      .o_bw_evt       (),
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

  hly_mem_bfm #(
      .ID_W  (MEM_ID_W),
      .DATA_W(MEM_DATA_W),
      .PORT  (PORT_ID)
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
  // Expected memory, kept apart from the model's image
  // ==========================================================================

  logic [7:0] shadow[pa_t];

  function automatic logic [7:0] expect_byte(pa_t addr);
    return shadow.exists(addr) ? shadow[addr] : mem_fill_byte(addr);
  endfunction

  function automatic line_t expect_line(la_t la);
    line_t line;
    for (int lane = 0; lane < 64; lane++) begin
      line[lane*8+:8] = expect_byte({la, 6'd0} + pa_t'(lane));
    end
    return line;
  endfunction

  function automatic bit wr_fails(la_t la);
    return la >= WR_ERR_LO && la < WR_BASE + 34'(WR_BLOCKS * 4);
  endfunction

  function automatic bit rd_fails(la_t la);
    return la >= RD_ERR_LO && la <= RD_ERR_HI;
  endfunction

  // ==========================================================================
  // Slice stand-ins
  // ==========================================================================

  longint unsigned cycle;
  bit              readback;
  bit              full_mode;
  int unsigned     rd_quota;
  int unsigned     wr_quota;
  la_t             readback_q    [   $];
  la_t             mshr_la       [  NS] [      MSHRS];
  bit              mshr_busy     [  NS] [      MSHRS];
  la_t             wbb_la        [  NS] [WBB_ENTRIES];
  bit              wbb_busy      [  NS] [WBB_ENTRIES];
  bit              line_busy     [la_t];
  bit              line_written  [la_t];
  int unsigned     reads_sent    [  NS];
  int unsigned     writes_sent   [  NS];
  int unsigned     fills_seen;
  int unsigned     fill_errors;
  int unsigned     acks_seen;
  int unsigned     ack_errors;
  int unsigned     log_rd;
  int unsigned     log_wr;
  int unsigned     readback_left;
  int unsigned     hot_block;
  int unsigned     bursts_long;

  function automatic int free_index(ref bit busy[], input int unsigned size);
    int candidates[$];
    for (int idx = 0; idx < int'(size); idx++) begin
      if (!busy[idx]) begin
        candidates.push_back(idx);
      end
    end
    return (candidates.size() == 0) ? -1 : candidates[$urandom_range(candidates.size()-1, 0)];
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      for (int unsigned slc = 0; slc < NS; slc++) begin
        // Reads
        if (!rd_valid[slc] && (full_mode || $urandom_range(3, 0) != 0)) begin
          int  id;
          la_t la;
          bit  busy[];
          busy = new[MSHRS];
          foreach (busy[idx]) busy[idx] = mshr_busy[slc][idx];
          id = free_index(busy, MSHRS);
          if (id >= 0 && !readback && reads_sent[slc] < rd_quota) begin
            la = full_mode ? RD_BASE + 34'(reads_sent[slc] * NS + slc) :
                RD_BASE + 34'($urandom_range(4095, 0));
            reads_sent[slc]++;
          end else if (id >= 0 && readback && readback_q.size() != 0) begin
            la = readback_q.pop_front();
          end else begin
            id = -1;
          end
          if (id >= 0) begin
            rd[slc].la         = la;
            rd[slc].id         = MSHR_W'(id);
            rd[slc].part       = part_t'($urandom_range(PARTS - 1, 0));
            rd[slc].iso        = $urandom_range(3, 0) == 0;
            mshr_la[slc][id]   = la;
            mshr_busy[slc][id] = 1'b1;
            rd_valid[slc]      = 1'b1;
          end
        end

        // Write-backs: slice slc owns position slc of every block
        if (!wr_valid[slc] && !readback && writes_sent[slc] < wr_quota &&
            (full_mode || $urandom_range(
                3, 0
            ) != 0)) begin
          int  id;
          la_t la;
          bit  busy[];
          busy = new[WBB_ENTRIES];
          foreach (busy[idx]) busy[idx] = wbb_busy[slc][idx];
          id = free_index(busy, WBB_ENTRIES);
          la = WR_BASE + 34'(
              ($urandom_range(1, 0) == 0 ? hot_block : $urandom_range(WR_BLOCKS - 1, 0)) * 4 + slc);
          if (full_mode) begin
            la = FULL_WR_BASE + 34'(writes_sent[slc] * 4 + slc);
          end
          if (id >= 0 && !line_busy.exists(la)) begin
            wr[slc].la   = la;
            wr[slc].id   = WBB_W'(id);
            wr[slc].part = part_t'($urandom_range(PARTS - 1, 0));
            wr[slc].iso  = $urandom_range(3, 0) == 0;
            wr[slc].mask = (full_mode || $urandom_range(1, 0) == 0) ? '1 : {$urandom, $urandom};
            for (int word = 0; word < 16; word++) begin
              wr[slc].data[word*32+:32] = $urandom;
            end
            if (!wr_fails(la)) begin
              for (int lane = 0; lane < 64; lane++) begin
                if (wr[slc].mask[lane]) begin
                  shadow[{la, 6'd0}+pa_t'(lane)] = wr[slc].data[lane*8+:8];
                end
              end
              line_written[la] = 1'b1;
            end
            wbb_la[slc][id]   = la;
            wbb_busy[slc][id] = 1'b1;
            line_busy[la]     = 1'b1;
            wr_valid[slc]     = 1'b1;
            writes_sent[slc]++;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (cycle % 16 == 0) begin
        hot_block = $urandom_range(WR_BLOCKS - 1, 0);
      end
      if (awvalid && awready && int'(awid) < MEM_WR_IDS && awlen != 0) begin
        bursts_long++;
      end
      for (int unsigned slc = 0; slc < NS; slc++) begin
        if (rd_valid[slc] && rd_ready[slc]) begin
          rd_valid[slc] <= 1'b0;
        end
        if (wr_valid[slc] && wr_ready[slc]) begin
          wr_valid[slc] <= 1'b0;
        end
        if (fill_valid[slc]) begin
          int unsigned id;
          id = int'(fill[slc].id);
          if (!mshr_busy[slc][id]) begin
            $error("slice %0d: fill for idle MSHR %0d", slc, id);
          end else begin
            if (fill[slc].err != rd_fails(mshr_la[slc][id])) begin
              $error("slice %0d: fill of line %h err %0b", slc, mshr_la[slc][id], fill[slc].err);
            end
            if (!fill[slc].err && fill[slc].data != expect_line(mshr_la[slc][id])) begin
              $error("slice %0d: fill of line %h has wrong data", slc, mshr_la[slc][id]);
            end
            if (readback) begin
              readback_left--;
            end
            fill_errors += fill[slc].err;
            mshr_busy[slc][id] = 1'b0;
            fills_seen++;
          end
        end
        if (ack_valid[slc]) begin
          int unsigned id;
          id = int'(ack[slc].id);
          if (!wbb_busy[slc][id]) begin
            $error("slice %0d: ack for idle entry %0d", slc, id);
          end else begin
            if (ack[slc].err != wr_fails(wbb_la[slc][id])) begin
              $error("slice %0d: ack of line %h err %0b", slc, wbb_la[slc][id], ack[slc].err);
            end
            ack_errors += ack[slc].err;
            line_busy.delete(wbb_la[slc][id]);
            wbb_busy[slc][id] = 1'b0;
            acks_seen++;
          end
        end
      end
      if (err_valid) begin
        la_t la;
        la = err.addr[PA_W-1:LINE_OFF_W];
        if (err.cause == ERR_MEM_RD && int'(err.src) >= ERR_SRC_SLICE) begin
          if (!rd_fails(
                  la
              ) || int'(err.src) < ERR_SRC_SLICE + PORT_ID * NS ||
                  int'(err.src) >= ERR_SRC_SLICE + PORT_ID * NS + NS) begin
            $error("read error logged for line %h source %0d", la, err.src);
          end
          log_rd++;
        end else if (err.cause == ERR_MEM_WR && int'(err.src) >= ERR_SRC_SLICE) begin
          if (!wr_fails(la) || int'(err.src) != ERR_SRC_SLICE + PORT_ID * NS + int'(la[1:0])) begin
            $error("write error logged for line %h source %0d", la, err.src);
          end
          log_wr++;
        end else begin
          $error("unexpected error log cause %0d source %0d", err.cause, err.src);
        end
      end
    end
  end

  // ==========================================================================
  // Uncached streams
  // ==========================================================================

  typedef struct {
    logic  write;
    tag_t  tag;
    line_t data;
    mask_t check;
  } unc_expect_t;

  unc_expect_t unc_expect_q[UNC_STREAMS] [$];
  int unsigned pieces_sent [UNC_STREAMS];
  int unsigned pieces_done [UNC_STREAMS];
  tag_t        next_tag    [UNC_STREAMS];

  always @(negedge clk) begin
    if (rst_n) begin
      for (int unsigned stream = 0; stream < UNC_STREAMS; stream++) begin
        if (!unc_valid[stream] && pieces_sent[stream] < PIECES && $urandom_range(2, 0) == 0) begin
          hly_unc_req_t piece;
          unc_expect_t  expected;
          int unsigned  bytes;
          int unsigned  offset;
          int unsigned  start;
          int unsigned  beats;
          pa_t          line_pa;
          piece.size = 3'($urandom_range(5, 0));
          bytes = 1 << piece.size;
          offset = $urandom_range(63, 0);
          start = offset & ~(bytes - 1);
          beats = (64 - start) / bytes;
          piece.len = 6'($urandom_range(beats - 1, 0));
          line_pa = UNC_BASE + pa_t'(stream * 4096) + pa_t'($urandom_range(UNC_LINES - 1, 0) * 64);
          piece.addr = line_pa + pa_t'(offset);
          piece.write = $urandom_range(1, 0);
          piece.tag = next_tag[stream];
          piece.part = part_t'(stream);
          piece.iso = $urandom_range(3, 0) == 0;
          for (int word = 0; word < 16; word++) begin
            piece.data[word*32+:32] = $urandom;
          end
          piece.strb     = '0;
          expected.check = '0;
          for (int lane = 0; lane < 64; lane++) begin
            if (lane >= int'(offset) && lane < int'(start + (piece.len + 1) * bytes)) begin
              piece.strb[lane]     = $urandom_range(3, 0) != 0;
              expected.check[lane] = 1'b1;
            end
          end
          expected.write = piece.write;
          expected.tag   = piece.tag;
          for (int lane = 0; lane < 64; lane++) begin
            if (piece.write && piece.strb[lane]) begin
              shadow[line_pa+pa_t'(lane)] = piece.data[lane*8+:8];
            end
            expected.data[lane*8+:8] = expect_byte(line_pa + pa_t'(lane));
          end
          unc_expect_q[stream].push_back(expected);
          unc[stream]       = piece;
          unc_valid[stream] = 1'b1;
          next_tag[stream]++;
          pieces_sent[stream]++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned stream = 0; stream < UNC_STREAMS; stream++) begin
        if (unc_valid[stream] && unc_ready[stream]) begin
          unc_valid[stream] <= 1'b0;
        end
        if (unc_rsp_valid[stream]) begin
          unc_expect_t expected;
          if (unc_expect_q[stream].size() == 0) begin
            $error("stream %0d: response with nothing outstanding", stream);
          end else begin
            expected = unc_expect_q[stream].pop_front();
            if (unc_rsp[stream].write != expected.write || unc_rsp[stream].tag != expected.tag) begin
              $error("stream %0d: response tag %0d write %0b, expected tag %0d write %0b", stream,
                     unc_rsp[stream].tag, unc_rsp[stream].write, expected.tag, expected.write);
            end
            if (unc_rsp[stream].resp != 2'b00) begin
              $error("stream %0d: response %0d", stream, unc_rsp[stream].resp);
            end
            for (int lane = 0; lane < 64; lane++) begin
              if (!expected.write && expected.check[lane] &&
                  unc_rsp[stream].data[lane*8+:8] != expected.data[lane*8+:8]) begin
                $error("stream %0d: tag %0d lane %0d read %h, expected %h", stream, expected.tag,
                       lane, unc_rsp[stream].data[lane*8+:8], expected.data[lane*8+:8]);
              end
            end
            pieces_done[stream]++;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  function automatic bit traffic_done();
    for (int unsigned slc = 0; slc < NS; slc++) begin
      if (reads_sent[slc] < rd_quota || writes_sent[slc] < wr_quota || rd_valid[slc] ||
          wr_valid[slc]) begin
        return 1'b0;
      end
      for (int idx = 0; idx < int'(MSHRS); idx++) begin
        if (mshr_busy[slc][idx]) return 1'b0;
      end
      for (int idx = 0; idx < int'(WBB_ENTRIES); idx++) begin
        if (wbb_busy[slc][idx]) return 1'b0;
      end
    end
    for (int unsigned stream = 0; stream < UNC_STREAMS; stream++) begin
      if (pieces_done[stream] < PIECES) return 1'b0;
    end
    return 1'b1;
  endfunction

  initial begin
    cfg               = '0;
    cfg.age_limit     = 8'd16;
    cfg.coalesce_wait = 8'd8;
    // Regulation ranks only, because this bench sends whatever is over budget
    for (int part = 0; part < PARTS; part++) begin
      cfg.bw[part].mode  = hly_bw_mode_e'($urandom_range(2, 0));
      cfg.bw[part].rate  = BW_RATE_W'($urandom_range(2047, 0));
      cfg.bw[part].burst = BW_BURST_W'($urandom_range(8, 1));
    end
    rst_n             = 1'b0;
    rd_valid          = '0;
    wr_valid          = '0;
    unc_valid         = '0;
    rd                = '0;
    wr                = '0;
    unc               = '0;
    cycle             = 0;
    readback          = 1'b0;
    full_mode         = 1'b0;
    rd_quota          = READS;
    wr_quota          = WRITES;
    fills_seen        = 0;
    fill_errors       = 0;
    acks_seen         = 0;
    ack_errors        = 0;
    log_rd            = 0;
    log_wr            = 0;
    hot_block         = 0;
    bursts_long       = 0;
    for (int unsigned slc = 0; slc < NS; slc++) begin
      reads_sent[slc]  = 0;
      writes_sent[slc] = 0;
      for (int idx = 0; idx < int'(MSHRS); idx++) mshr_busy[slc][idx] = 1'b0;
      for (int idx = 0; idx < int'(WBB_ENTRIES); idx++) wbb_busy[slc][idx] = 1'b0;
    end
    for (int unsigned stream = 0; stream < UNC_STREAMS; stream++) begin
      pieces_sent[stream] = 0;
      pieces_done[stream] = 0;
      next_tag[stream]    = '0;
    end
    u_mem.set_ready_rate(75);
    u_mem.set_latency_jitter(30);
    u_mem.set_rd_err_range({RD_ERR_LO, 6'd0}, {RD_ERR_HI, 6'h3f}, 2'b10);
    u_mem.set_wr_err_range({WR_ERR_LO, 6'd0}, {WR_BASE + 34'(WR_BLOCKS * 4 - 1), 6'h3f}, 2'b11);
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    while (!traffic_done()) @(posedge clk);
    repeat (20) @(posedge clk);

    // Full rate with a memory that never stalls
    u_mem.set_ready_rate(100);
    u_mem.set_latency_jitter(0);
    for (int unsigned phase = 0; phase < 2; phase++) begin
      longint unsigned start;
      for (int unsigned slc = 0; slc < NS; slc++) begin
        reads_sent[slc]  = 0;
        writes_sent[slc] = 0;
      end
      rd_quota = (phase == 0) ? FULL_LINES : 0;
      wr_quota = (phase == 1) ? FULL_LINES : 0;
      @(negedge clk);
      full_mode = 1'b1;
      start     = cycle;
      while (!traffic_done()) @(posedge clk);
      full_mode = 1'b0;
      $display("full rate: %0d %s in %0d cycles", NS * FULL_LINES,
               (phase == 0) ? "fills" : "write-backs", cycle - start);
      // The slices' own entries bound the lines in flight below the port's limit
      if ((phase == 0 ? NS * MSHRS : NS * WBB_ENTRIES) >= MEM_FILL_IDS &&
          cycle - start > FULL_LIMIT) begin
        $error("full rate: %0d lines took %0d cycles", NS * FULL_LINES, cycle - start);
      end
      repeat (20) @(posedge clk);
    end

    // Read back every line that was written, through the fills
    foreach (line_written[la]) begin
      readback_q.push_back(la);
    end
    readback_left = readback_q.size();
    readback      = 1'b1;
    wait (readback_left == 0);
    repeat (20) @(posedge clk);

    if (fill_errors == 0 || ack_errors == 0) begin
      $error("error paths not reached: %0d failed fills, %0d failed acks", fill_errors, ack_errors);
    end
    if (NS > 1 && bursts_long == 0) begin
      $error("no write-backs were coalesced");
    end
    if (log_rd != fill_errors) begin
      $error("%0d failed fills, %0d read errors logged", fill_errors, log_rd);
    end
    if (log_wr != ack_errors) begin
      $error("%0d failed write-backs, %0d write errors logged", ack_errors, log_wr);
    end
    $display("fills %0d (%0d failed), acks %0d (%0d failed), read back %0d lines, pieces %0d",
             fills_seen, fill_errors, acks_seen, ack_errors, line_written.num(),
             pieces_done[0] + pieces_done[1]);
    $display("write-back bursts of more than one line %0d", bursts_long);
    u_mem.print_stats();
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: no completion after %0d cycles", WATCHDOG);
  end

endmodule
