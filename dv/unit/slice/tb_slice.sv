// ============================================================================
// tb_slice.sv : slice unit testbench with a byte-image reference
// ============================================================================

// Every line is given one source and one input, so its requests are
// performed in acceptance order and each read is checked against the image
// as it stood when the read was accepted.
module tb_slice;

  import hly_pkg::*;
  import tb_slice_pkg::*;

  typedef struct {
    hly_req_t    req;
    expect_e     err_expect;
    int unsigned serial;
  } send_t;

  typedef struct {
    la_t         la;
    hly_op_e     op;
    line_t       data;
    mask_t       known;
    expect_e     err_expect;
    longint      accepted;
    int unsigned serial;
  } pending_t;

  // ==========================================================================
  // Clock, reset, settings
  // ==========================================================================

  logic     clk;
  logic     rst_n;
  hly_cfg_t cfg;
  longint   cycle;
  longint   max_cycles;
  string    test_name;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles)
      $fatal(1, "watchdog: %s not finished after %0d cycles", test_name, cycle);
  end

  // ==========================================================================
  // Device and memory stand-in
  // ==========================================================================

  logic                             host_valid;
  hly_req_t                         host_req;
  logic                             host_ready;
  logic                             stash_valid;
  hly_req_t                         stash_req;
  logic                             stash_ready;
  logic                             rsp_valid;
  hly_rsp_t                         rsp;
  logic                             rsp_ready;
  logic                             mem_rd_valid;
  hly_mem_rd_t                      mem_rd;
  logic                             mem_rd_ready;
  logic                             fill_valid;
  hly_fill_t                        fill;
  logic                             mem_wr_valid;
  hly_mem_wr_t                      mem_wr;
  logic                             mem_wr_ready;
  logic                             wr_ack_valid;
  hly_wr_ack_t                      wr_ack;
  hly_bw_vec_t                      bw_vec;
  logic           [      PARTS-1:0] at_cap;
  logic                             init_done;
  logic                             err_valid;
  hly_err_t                         err;
  hly_slice_evt_t                   evt;
  logic                             walk_start;
  hly_walk_cmd_t                    walk_cmd;
  logic                             walk_done;
  logic           [WALK_KEPT_W-1:0] walk_kept;

  hly_slice #(
      .SLICE_ID(SLICE_ID),
      .SLICES  (SLICES),
      .SETS    (SETS)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (slice_cfg(cfg)),
      .i_host_valid  (host_valid),
      .i_host_req    (host_req),
      .o_host_ready  (host_ready),
      .i_stash_valid (stash_valid),
      .i_stash_req   (stash_req),
      .o_stash_ready (stash_ready),
      .o_rsp_valid   (rsp_valid),
      .o_rsp         (rsp),
      .i_rsp_ready   (rsp_ready),
      .o_mem_rd_valid(mem_rd_valid),
      .o_mem_rd      (mem_rd),
      .i_mem_rd_ready(mem_rd_ready),
      .i_fill_valid  (fill_valid),
      .i_fill        (fill),
      .o_mem_wr_valid(mem_wr_valid),
      .o_mem_wr      (mem_wr),
      .i_mem_wr_ready(mem_wr_ready),
      .i_wr_ack_valid(wr_ack_valid),
      .i_wr_ack      (wr_ack),
      .i_bw_vec      (bw_vec),
      .o_at_cap      (at_cap),
      .o_init_done   (init_done),
      .i_walk_start  (walk_start),
      .i_walk        (walk_cmd),
      .o_walk_done   (walk_done),
      .o_walk_kept   (walk_kept),
      .o_err_valid   (err_valid),
      .o_err         (err),
      .o_evt         (evt)
  );

  tb_slice_mem u_mem (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_init_done (init_done),
      .i_rd_valid  (mem_rd_valid),
      .i_rd        (mem_rd),
      .o_rd_ready  (mem_rd_ready),
      .o_fill_valid(fill_valid),
      .o_fill      (fill),
      .i_wr_valid  (mem_wr_valid),
      .i_wr        (mem_wr),
      .o_wr_ready  (mem_wr_ready),
      .o_ack_valid (wr_ack_valid),
      .o_ack       (wr_ack)
  );

  // ==========================================================================
  // Reference image and request bookkeeping
  // ==========================================================================

  line_t       image                 [   la_t];
  mask_t       image_known           [   la_t];
  part_t       line_part             [   la_t];
  src_t        line_src              [   la_t];
  logic        line_iso              [   la_t];
  logic        maybe_bad             [   la_t];
  pending_t    pending               [int];
  logic        tag_busy              [SOURCES] [   256];
  send_t       host_q                [      $];
  send_t       stash_q               [      $];
  hly_err_t    err_log               [      $];

  int          errors;
  int unsigned sent_count;
  int unsigned answered;
  int unsigned reads_checked;
  int unsigned bytes_checked;
  int unsigned slverr_count;
  int unsigned host_valid_pct;
  int unsigned stash_valid_pct;
  int unsigned rsp_ready_pct;
  logic        verbose;
  logic        allow_ecc_corr;
  logic        allow_any_err_log;
  int unsigned log_seen;
  int unsigned host_stall_cycles = 0;

  longint      last_write            [   la_t] [MASK_W];
  logic        walk_watch = 1'b0;
  logic        walk_touched          [   la_t];
  la_t         host_lines            [      $];
  la_t         stash_lines           [      $];

  // Acceptance and answer cycles of each request, by serial number
  int unsigned last_serial;
  longint      accept_cycle          [int];
  longint      answer_cycle          [int];

  task automatic fail(input string what);
    errors++;
    if (errors <= 30) $error("%s: %s", test_name, what);
  endtask

  function automatic logic is_read_op(input hly_op_e op);
    return op == OP_READ || op == OP_CONSUME || op == OP_BYP_READ;
  endfunction

  function automatic void touch(input la_t la);
    if (!image.exists(la)) begin
      image[la]       = initial_line(la);
      image_known[la] = '1;
    end
  endfunction

  // Lines of the pools, each with its own source, partition and ISO bit
  function automatic void add_line(input la_t la, input logic stash, input part_t part,
                                   input logic iso);
    touch(la);
    line_part[la] = part;
    line_iso[la]  = iso;
    u_mem.line_part[la] = part;
    u_mem.line_iso[la]  = iso;
    if (stash) begin
      line_src[la] = src_t'(SRC_STASH);
      u_mem.stash_line[la] = 1'b1;
      stash_lines.push_back(la);
    end else begin
      line_src[la] = src_t'(host_lines.size() % HOSTS);
      host_lines.push_back(la);
    end
  endfunction

  // ==========================================================================
  // Request senders
  // ==========================================================================

  task automatic send(input la_t la, input hly_op_e op, input mask_t mask = '1,
                      input line_t data = '0, input expect_e err_expect = EXPECT_OKAY,
                      input logic use_default = 1'b1);
    send_t       item;
    int unsigned src;
    int unsigned tag;
    logic        found;
    if (!line_src.exists(la)) add_line(la, 1'b0, '0, 1'b0);
    src   = line_src[la];
    found = 1'b0;
    while (!found) begin
      for (int unsigned offset = 0; offset < 256 && !found; offset++) begin
        tag = ($urandom + offset) % 256;
        if (!tag_busy[src][tag]) found = 1'b1;
      end
      if (!found) @(posedge clk);
    end
    tag_busy[src][tag] = 1'b1;
    item.req.src = src_t'(src);
    item.req.tag = tag_t'(tag);
    item.req.op = op;
    item.req.la = la;
    item.req.mask = is_read_op(op) ? '1 : mask;
    item.req.data = data;
    item.req.part = line_part[la];
    item.req.nt = $urandom_range(3) == 0;
    item.req.iso = line_iso[la];
    if (use_default) begin
      item.err_expect = (maybe_bad.exists(la) || u_mem.rd_err.exists(la)) ? EXPECT_EITHER :
          EXPECT_OKAY;
    end else begin
      item.err_expect = err_expect;
    end
    if (src == SRC_STASH) begin
      while (stash_q.size() >= 4) @(posedge clk);
    end else begin
      while (host_q.size() >= 4) @(posedge clk);
    end
    item.serial = sent_count;
    last_serial = sent_count;
    if (src == SRC_STASH) stash_q.push_back(item);
    else host_q.push_back(item);
    sent_count++;
  endtask

  // Apply an accepted request to the image and note what it must return
  task automatic accept(input send_t item);
    pending_t entry;
    la_t      la;
    int       key;
    la  = item.req.la;
    key = item.req.src * 256 + item.req.tag;
    if (verbose) begin
      $display("%0d: take %s %h part %0d src %0d tag %0d mask %h", cycle, item.req.op.name(), la,
               item.req.part, item.req.src, item.req.tag, item.req.mask);
    end
    entry.la         = la;
    entry.op         = item.req.op;
    entry.data       = image[la];
    entry.known      = image_known[la];
    entry.err_expect = item.err_expect;
    entry.accepted   = cycle;
    entry.serial     = item.serial;
    accept_cycle[item.serial] = cycle;
    if (walk_watch) walk_touched[la] = 1'b1;
    if (pending.exists(key))
      fail($sformatf("request %0d.%0d sent twice", item.req.src, item.req.tag));
    pending[key] = entry;
    case (item.req.op)
      OP_CONSUME: image_known[la] = '0;
      OP_WRITE, OP_BYP_WRITE: begin
        for (int unsigned byte_idx = 0; byte_idx < MASK_W; byte_idx++) begin
          if (item.req.mask[byte_idx]) begin
            image[la][8*byte_idx+:8]  = item.req.data[8*byte_idx+:8];
            image_known[la][byte_idx] = 1'b1;
            last_write[la][byte_idx]  = $time;
          end
        end
      end
      default: ;
    endcase
  endtask

  // ==========================================================================
  // Input drivers
  // ==========================================================================

  logic host_hold_r;
  logic stash_hold_r;

  always @(posedge clk) begin
    if (!rst_n) begin
      host_valid   <= 1'b0;
      stash_valid  <= 1'b0;
      host_hold_r  <= 1'b0;
      stash_hold_r <= 1'b0;
    end else begin
      if (!init_done && (host_ready || stash_ready)) fail("input ready before o_init_done");

      if (host_valid && host_ready) begin
        accept(host_q.pop_front());
      end
      if (host_valid && !host_ready) host_stall_cycles++;
      if (stash_valid && stash_ready) begin
        accept(stash_q.pop_front());
      end

      // Queue heads, each held until taken
      if (host_valid && !host_ready) begin
        host_valid <= 1'b1;
      end else if (host_q.size() != 0 && $urandom_range(99) < host_valid_pct) begin
        host_valid <= 1'b1;
        host_req   <= host_q[0].req;
      end else begin
        host_valid <= 1'b0;
      end
      if (stash_valid && !stash_ready) begin
        stash_valid <= 1'b1;
      end else if (stash_q.size() != 0 && $urandom_range(99) < stash_valid_pct) begin
        stash_valid <= 1'b1;
        stash_req   <= stash_q[0].req;
      end else begin
        stash_valid <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Response and error monitors
  // ==========================================================================

  logic     rsp_hold_r;
  hly_rsp_t rsp_last_r;

  always @(posedge clk) begin
    pending_t entry;
    int       key;
    if (!rst_n) begin
      rsp_ready  <= 1'b0;
      rsp_hold_r <= 1'b0;
    end else begin
      if (rsp_hold_r && (!rsp_valid || rsp !== rsp_last_r)) fail("response changed before ready");
      rsp_hold_r <= rsp_valid && !rsp_ready;
      rsp_last_r <= rsp;

      if (rsp_valid && rsp_ready) begin
        key = rsp.src * 256 + rsp.tag;
        if (verbose)
          $display("%0d: answer src %0d tag %0d err %b", cycle, rsp.src, rsp.tag, rsp.err);
        if ($isunknown({rsp.src, rsp.tag, rsp.err})) begin
          fail("unknown response");
        end else if (!pending.exists(key)) begin
          fail($sformatf("response to %0d.%0d, which is not outstanding", rsp.src, rsp.tag));
        end else begin
          entry = pending[key];
          pending.delete(key);
          answer_cycle[entry.serial] = cycle;
          tag_busy[rsp.src][rsp.tag] = 1'b0;
          answered++;
          if (rsp.err) slverr_count++;
          if (entry.err_expect == EXPECT_OKAY && rsp.err) begin
            fail($sformatf("%s of line %h answered SLVERR", entry.op.name(), entry.la));
          end else if (entry.err_expect == EXPECT_SLVERR && !rsp.err) begin
            fail($sformatf("%s of line %h answered OKAY, SLVERR expected", entry.op.name(), entry.la
                 ));
          end else if (is_read_op(entry.op) && !rsp.err) begin
            reads_checked++;
            for (int unsigned byte_idx = 0; byte_idx < MASK_W; byte_idx++) begin
              if (!entry.known[byte_idx]) continue;
              bytes_checked++;
              if (rsp.data[8*byte_idx+:8] !== entry.data[8*byte_idx+:8]) begin
                fail($sformatf(
                     "%s of line %h (accepted in cycle %0d): byte %0d is %h, expected %h",
                     entry.op.name(),
                     entry.la,
                     entry.accepted,
                     byte_idx,
                     rsp.data[8*byte_idx+:8],
                     entry.data[8*byte_idx+:8]
                     ));
                break;
              end
            end
          end
        end
      end
      rsp_ready <= $urandom_range(99) < rsp_ready_pct;

      // Errors reported by the slice
      if (err_valid) begin
        log_seen++;
        if (err.src !== ERR_SRC_W'(ERR_SRC_SLICE + SLICE_ID))
          fail($sformatf("error source %0d", err.src));
        err_log.push_back(err);
        if (!allow_any_err_log && !(allow_ecc_corr && err.cause == ERR_ECC_CORR)) begin
          fail($sformatf("unexpected error %s at %h", err.cause.name(), err.addr));
        end
      end
    end
  end

  // A failed write-back loses its bytes, unless written after it was sent
  always @(posedge clk) begin
    if (rst_n) begin
      while (u_mem.write_log.size() != 0) begin
        automatic write_log_t entry = u_mem.write_log.pop_front();
        if (entry.err) lose_bytes(entry.la, entry.mask, entry.sent);
      end
    end
  end

  function automatic void lose_bytes(input la_t la, input mask_t mask, input longint sent);
    for (int unsigned byte_idx = 0; byte_idx < MASK_W; byte_idx++) begin
      if (mask[byte_idx] && !(last_write.exists(la) && last_write[la][byte_idx] > sent)) begin
        image_known[la][byte_idx] = 1'b0;
      end
    end
    foreach (pending[key]) begin
      if (pending[key].la == la) pending[key].known &= ~mask;
    end
  endfunction

  // ==========================================================================
  // Test tasks
  // ==========================================================================

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Every request answered and the memory stand-in idle for a while, so
  // that buffered write-backs have gone out
  task automatic drain();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 200) begin
      @(posedge clk);
      if (host_q.size() != 0 || stash_q.size() != 0 || host_valid || stash_valid || pending.size() != 0
          || u_mem.outstanding() != 0 || mem_rd_valid || mem_wr_valid) begin
        quiet = 0;
      end else begin
        quiet++;
      end
    end
  endtask

  task automatic wait_answered(input la_t la);
    logic busy;
    busy = 1'b1;
    while (busy) begin
      @(posedge clk);
      busy = 1'b0;
      foreach (pending[key]) if (pending[key].la == la) busy = 1'b1;
      foreach (host_q[idx]) if (host_q[idx].req.la == la) busy = 1'b1;
      foreach (stash_q[idx]) if (stash_q[idx].req.la == la) busy = 1'b1;
    end
  endtask

  // Read back every pool line and compare with the image
  task automatic sweep();
    foreach (host_lines[idx]) send(host_lines[idx], OP_READ);
    foreach (stash_lines[idx]) send(stash_lines[idx], OP_READ);
    drain();
  endtask

  function automatic hly_op_e pick_op(
      input int unsigned weight_read, input int unsigned weight_write,
      input int unsigned weight_full, input int unsigned weight_consume,
      input int unsigned weight_byp_read, input int unsigned weight_byp_write, output mask_t mask);
    int unsigned total;
    int unsigned draw;
    total = weight_read + weight_write + weight_full + weight_consume + weight_byp_read + weight_byp_write;
    draw = $urandom_range(total - 1);
    mask = random_mask();
    if (draw < weight_read) return OP_READ;
    draw -= weight_read;
    if (draw < weight_write) return OP_WRITE;
    draw -= weight_write;
    if (draw < weight_full) begin
      mask = '1;
      return OP_WRITE;
    end
    draw -= weight_full;
    if (draw < weight_consume) return OP_CONSUME;
    draw -= weight_consume;
    if (draw < weight_byp_read) return OP_BYP_READ;
    return OP_BYP_WRITE;
  endfunction

  // Random operations over the pools
  task automatic random_traffic(input int unsigned count, input int unsigned stash_pct = 20,
                                input int unsigned weight_consume = 5);
    mask_t   mask;
    hly_op_e op;
    la_t     la;
    for (int unsigned index = 0; index < count; index++) begin
      if (stash_lines.size() != 0 && (host_lines.size() == 0 || $urandom_range(
              99
          ) < stash_pct)) begin
        la = stash_lines[$urandom_range(stash_lines.size()-1)];
        op = pick_op(20, 10, 50, weight_consume, 10, 10, mask);
      end else begin
        la = host_lines[$urandom_range(host_lines.size()-1)];
        op = pick_op(35, 20, 15, weight_consume, 12, 13, mask);
      end
      send(la, op, mask, random_line());
    end
  endtask

  // Pools spread over a few sets, mixing partitions
  function automatic void make_pools(input int unsigned sets, input int unsigned host_per_set,
                                     input int unsigned stash_per_set,
                                     input int unsigned first_set = 0);
    int unsigned set;
    part_t       part;
    for (int unsigned set_idx = 0; set_idx < sets; set_idx++) begin
      set = (first_set + set_idx * 7) % SETS;
      for (int unsigned line_idx = 0; line_idx < host_per_set + stash_per_set; line_idx++) begin
        case ($urandom_range(
            9
        ))
          0, 1:    part = 3'd1;
          2:       part = 3'd2;
          3:       part = 3'd7;
          default: part = 3'd0;
        endcase
        add_line(line_at(set, LTAG_W'({$urandom, $urandom})), line_idx >= host_per_set, part,
                 $urandom_range(9) == 0);
      end
    end
  endfunction

  `include "tb_slice_tests.svh"

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    longint init_cycles;
    errors            = 0;
    sent_count        = 0;
    answered          = 0;
    reads_checked     = 0;
    bytes_checked     = 0;
    slverr_count      = 0;
    log_seen          = 0;
    host_valid_pct    = 80;
    stash_valid_pct   = 60;
    rsp_ready_pct     = 85;
    allow_ecc_corr    = 1'b0;
    allow_any_err_log = 1'b0;
    cycle             = 0;
    foreach (tag_busy[src, tag]) tag_busy[src][tag] = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    verbose = $test$plusargs("VERBOSE");
    u_mem.verbose = verbose;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 400000;

    // Partition masks: all ways, a quarter, the rest, one way, none
    for (int unsigned part = 0; part < PARTS; part++) cfg.part_mask[part] = '1;
    cfg.part_mask[1]   = 16'h000F;
    cfg.part_mask[2]   = 16'hFFF0;
    cfg.part_mask[3]   = 16'h0001;
    cfg.part_mask[7]   = 16'h0000;
    cfg.ring_overwrite = '0;
    cfg.age_limit      = 8'd64;
    cfg.coalesce_wait  = 8'd8;
    cfg.scrub_interval = '0;

    bw_vec             = '0;
    walk_start         = 1'b0;
    walk_cmd           = '0;
    rst_n              = 1'b0;
    wait_cycles(5);
    rst_n <= 1'b1;
    init_cycles = 0;
    while (!init_done) begin
      @(posedge clk);
      init_cycles++;
      if (init_cycles > SETS + 64) begin
        $fatal(1, "o_init_done not set %0d cycles after reset", init_cycles);
      end
    end

    run_test(test_name);

    if (pending.size() != 0) fail($sformatf("%0d requests not answered", pending.size()));
    $display(
        "%s: %0d requests, %0d answered, %0d reads checked (%0d bytes), %0d SLVERR, %0d memory reads (%0d ISO), %0d write-backs (%0d ISO), %0d errors",
        test_name, sent_count, answered, reads_checked, bytes_checked, slverr_count,
        u_mem.reads_total, u_mem.reads_iso, u_mem.writes_total, u_mem.writes_iso,
        errors + u_mem.errors);
    if (errors == 0 && u_mem.errors == 0 && answered > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

endmodule
