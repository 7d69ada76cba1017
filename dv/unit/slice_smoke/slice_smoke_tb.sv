// ============================================================================
// slice_smoke_tb.sv : directed slice smoke test against a byte image
// ============================================================================

module slice_smoke_tb;

  import hly_pkg::*;

  localparam int unsigned SLICES = 8;
  localparam int unsigned SETS = 64;
  localparam int unsigned SB = $clog2(SLICES);
  localparam int unsigned XB = $clog2(SETS);
  localparam int unsigned HIT_LAT = 7;
  localparam int unsigned FILL_LAT = 24;
  localparam int unsigned ACK_LAT = 12;
  localparam int unsigned WATCHDOG = 200000;

  logic           clk;
  logic           rst_n;
  hly_cfg_t       cfg;
  logic           host_valid;
  hly_req_t       host_req;
  logic           host_ready;
  logic           rsp_valid;
  hly_rsp_t       rsp;
  logic           mem_rd_valid;
  hly_mem_rd_t    mem_rd;
  logic           fill_valid;
  hly_fill_t      fill;
  logic           mem_wr_valid;
  hly_mem_wr_t    mem_wr;
  logic           ack_valid;
  hly_wr_ack_t    ack;
  logic           init_done;
  logic           err_valid;
  hly_err_t       err;
  hly_slice_evt_t evt;

  int unsigned    cycle;
  int unsigned    errors;
  int unsigned    checks;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  hly_slice #(
      .SLICE_ID(0),
      .SLICES  (SLICES),
      .SETS    (SETS)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cfg         (slice_cfg(cfg)),
      .i_host_valid  (host_valid),
      .i_host_req    (host_req),
      .o_host_ready  (host_ready),
      .i_stash_valid (1'b0),
      .i_stash_req   ('0),
      .o_stash_ready (),
      .o_rsp_valid   (rsp_valid),
      .o_rsp         (rsp),
      .i_rsp_ready   (1'b1),
      .o_mem_rd_valid(mem_rd_valid),
      .o_mem_rd      (mem_rd),
      .i_mem_rd_ready(1'b1),
      .i_fill_valid  (fill_valid),
      .i_fill        (fill),
      .o_mem_wr_valid(mem_wr_valid),
      .o_mem_wr      (mem_wr),
      .i_mem_wr_ready(1'b1),
      .i_wr_ack_valid(ack_valid),
      .i_wr_ack      (ack),
      .i_bw_vec      ('0),
      .o_at_cap      (),
      .o_init_done   (init_done),
      .i_walk_start  (1'b0),
      .i_walk        ('0),
      .o_walk_done   (),
      .o_walk_kept   (),
      .o_err_valid   (err_valid),
      .o_err         (err),
      .o_evt         (evt)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: smoke test not finished after %0d cycles", WATCHDOG);
  end

  // ==========================================================================
  // Memory: in-order line reads and acknowledged writes after fixed delays
  // ==========================================================================

  line_t       memory [la_t];
  hly_fill_t   fill_q [   $];
  int unsigned fill_at[   $];
  hly_wr_ack_t ack_q  [   $];
  int unsigned ack_at [   $];
  int unsigned reads;
  int unsigned writes;

  function automatic line_t mem_line(la_t la);
    line_t value;
    if (!memory.exists(la)) begin
      for (int unsigned word = 0; word < LINE_W / 32; word++) begin
        value[32*word+:32] = {la[23:0], 8'(word)};
      end
      memory[la] = value;
    end
    return memory[la];
  endfunction

  always @(posedge clk) begin
    fill_valid <= 1'b0;
    ack_valid  <= 1'b0;
    if (rst_n && mem_rd_valid) begin
      fill_q.push_back('{id: mem_rd.id, data: mem_line(mem_rd.la), err: 1'b0});
      fill_at.push_back(cycle + FILL_LAT);
      reads++;
    end
    if (rst_n && mem_wr_valid) begin
      line_t value;
      value = mem_line(mem_wr.la);
      for (int unsigned byte_idx = 0; byte_idx < MASK_W; byte_idx++) begin
        if (mem_wr.mask[byte_idx]) value[8*byte_idx+:8] = mem_wr.data[8*byte_idx+:8];
      end
      memory[mem_wr.la] = value;
      ack_q.push_back('{id: mem_wr.id, err: 1'b0});
      ack_at.push_back(cycle + ACK_LAT);
      writes++;
    end
    if (fill_q.size() != 0 && fill_at[0] <= cycle) begin
      fill_valid <= 1'b1;
      fill       <= fill_q.pop_front();
      void'(fill_at.pop_front());
    end
    if (ack_q.size() != 0 && ack_at[0] <= cycle) begin
      ack_valid <= 1'b1;
      ack       <= ack_q.pop_front();
      void'(ack_at.pop_front());
    end
  end

  // ==========================================================================
  // Requests, one at a time, checked against the byte image
  // ==========================================================================

  line_t image[la_t];

  function automatic la_t line_in_set(int unsigned tag, int unsigned set);
    la_t        la;
    logic [7:0] low;
    la  = (la_t'(tag) << (SB + XB)) | (la_t'(set) << SB);
    low = slice_of(la, SB, XB);
    return la | la_t'(low[SB-1:0]);
  endfunction

  function automatic line_t expected(la_t la);
    return image.exists(la) ? image[la] : mem_line(la);
  endfunction

  task automatic request(input hly_op_e op, input la_t la, input mask_t mask, input line_t data,
                         output int unsigned latency);
    int unsigned taken;
    host_req.src  <= 3'd1;
    host_req.tag  <= tag_t'(checks);
    host_req.op   <= op;
    host_req.la   <= la;
    host_req.mask <= mask;
    host_req.data <= data;
    host_req.part <= '0;
    host_req.nt   <= 1'b0;
    host_req.iso  <= 1'b0;
    host_valid    <= 1'b1;
    @(posedge clk);
    while (!host_ready) @(posedge clk);
    taken = cycle;
    host_valid <= 1'b0;
    @(posedge clk);
    while (!rsp_valid) @(posedge clk);
    latency = cycle - taken;
    if (rsp.err) begin
      $error("%s of %h answered SLVERR", op.name(), la);
      errors++;
    end
    if (rsp.tag != tag_t'(checks)) begin
      $error("%s of %h answered with tag %0d", op.name(), la, rsp.tag);
      errors++;
    end
    if (op == OP_WRITE) begin
      line_t value;
      value = expected(la);
      for (int unsigned byte_idx = 0; byte_idx < MASK_W; byte_idx++) begin
        if (mask[byte_idx]) value[8*byte_idx+:8] = data[8*byte_idx+:8];
      end
      image[la] = value;
    end else if (rsp.data !== expected(la)) begin
      $error("%s of %h returned %h, expected %h", op.name(), la, rsp.data[63:0], expected(la
             ) [63:0]);
      errors++;
    end
    checks++;
  endtask

  function automatic line_t random_line();
    line_t value;
    for (int unsigned word = 0; word < LINE_W / 32; word++) value[32*word+:32] = $urandom;
    return value;
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================

  la_t         lines   [$];
  int unsigned latency;

  initial begin
    errors     = 0;
    checks     = 0;
    reads      = 0;
    writes     = 0;
    cycle      = 0;
    host_valid = 1'b0;
    host_req   = '0;
    for (int unsigned part = 0; part < PARTS; part++) cfg.part_mask[part] = '1;
    cfg.part_mask[0]   = 16'h000F;
    cfg.ring_overwrite = '0;
    cfg.age_limit      = 8'd64;
    cfg.coalesce_wait  = 8'd8;
    cfg.scrub_interval = '0;
    rst_n              = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    while (!init_done) @(posedge clk);

    // Six lines of one set in a four-way partition, so that installs evict
    for (int unsigned index = 0; index < 6; index++) lines.push_back(line_in_set(index + 1, 5));

    // Read miss, then a hit within the idle latency
    request(OP_READ, lines[0], '1, '0, latency);
    request(OP_READ, lines[0], '1, '0, latency);
    if (latency != HIT_LAT) begin
      $error("idle read hit answered after %0d cycles, expected %0d", latency, HIT_LAT);
      errors++;
    end

    // Partial and full-line writes, then reads of every line
    for (int unsigned round = 0; round < 4; round++) begin
      foreach (lines[idx]) begin
        mask_t mask;
        mask = {$urandom, $urandom};
        if ((idx + round) % 3 == 0) mask = '1;
        request(OP_WRITE, lines[idx], mask, random_line(), latency);
      end
      foreach (lines[idx]) request(OP_READ, lines[idx], '1, '0, latency);
    end

    // New lines of the set, each read twice so that it is promoted, push
    // every earlier line out, and memory must then match the image
    for (int unsigned index = 0; index < 12; index++) begin
      request(OP_READ, line_in_set(index + 20, 5), '1, '0, latency);
      request(OP_READ, line_in_set(index + 20, 5), '1, '0, latency);
    end
    repeat (200) @(posedge clk);
    foreach (lines[idx]) begin
      if (memory[lines[idx]] !== image[lines[idx]]) begin
        $error("line %h in memory differs from the last write", lines[idx]);
        errors++;
      end
    end
    foreach (lines[idx]) request(OP_READ, lines[idx], '1, '0, latency);

    $display("smoke: %0d requests, %0d memory reads, %0d write-backs, %0d errors", checks, reads,
             writes, errors);
    if (reads == 0 || writes == 0) begin
      $error("the sequence did not reach memory in both directions");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
