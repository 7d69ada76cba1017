// ============================================================================
// tb_slice_mem.sv : memory stand-in for the slice memory ports
// ============================================================================

// Reads are answered out of order after random delays and sample the memory
// when their fill is sent. Writes change the memory only when their B is
// sent, so a read and a write of one line may pass each other, as AXI allows.
module tb_slice_mem
  import hly_pkg::*;
  import tb_slice_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_init_done,
    input  logic        i_rd_valid,
    input  hly_mem_rd_t i_rd,
    output logic        o_rd_ready,
    output logic        o_fill_valid,
    output hly_fill_t   o_fill,
    input  logic        i_wr_valid,
    input  hly_mem_wr_t i_wr,
    output logic        o_wr_ready,
    output logic        o_ack_valid,
    output hly_wr_ack_t o_ack
);

  // ==========================================================================
  // Knobs, set by the tests
  // ==========================================================================

  int unsigned rd_ready_pct = 80;
  int unsigned wr_ready_pct = 80;
  int unsigned rd_delay_min = 10;
  int unsigned rd_delay_max = 80;
  int unsigned wr_delay_min = 10;
  int unsigned wr_delay_max = 80;
  logic        hold_fills = 1'b0;
  logic        hold_acks = 1'b0;
  logic        fill_let_go              [       la_t];
  int unsigned acks_let_go = 0;
  logic        verbose = 1'b0;
  logic        rd_err                   [       la_t];
  logic        wr_err                   [       la_t];
  logic        stash_line               [       la_t];
  part_t       line_part                [       la_t];
  logic        line_iso                 [       la_t];

  // ==========================================================================
  // Memory image and statistics
  // ==========================================================================

  line_t       mem                      [       la_t];
  int unsigned reads_of                 [       la_t];
  int unsigned writes_of                [       la_t];
  write_log_t  write_log                [          $];
  write_log_t  all_writes               [          $];
  int unsigned out_host;
  int unsigned out_stash;
  int unsigned max_host;
  int unsigned max_stash;
  int unsigned max_total;
  int unsigned max_host_with_stash_full;
  int unsigned reads_total;
  int unsigned max_writes;
  int unsigned writes_total;
  int unsigned reads_iso;
  int unsigned writes_iso;
  int          errors;
  longint      cycle;

  logic        rd_busy                  [      MSHRS];
  la_t         rd_la                    [      MSHRS];
  longint      rd_due                   [      MSHRS];
  logic        rd_cls                   [      MSHRS];
  logic        wr_busy                  [WBB_ENTRIES];
  hly_mem_wr_t wr_req                   [WBB_ENTRIES];
  longint      wr_due                   [WBB_ENTRIES];
  longint      wr_sent                  [WBB_ENTRIES];

  logic        rd_hold_r;
  hly_mem_rd_t rd_last_r;
  logic        wr_hold_r;
  hly_mem_wr_t wr_last_r;

  function automatic line_t peek(input la_t la);
    if (!mem.exists(la)) mem[la] = initial_line(la);
    return mem[la];
  endfunction

  function automatic int unsigned outstanding();
    int unsigned count;
    count = 0;
    foreach (rd_busy[id]) count += rd_busy[id];
    foreach (wr_busy[id]) count += wr_busy[id];
    return count;
  endfunction

  function automatic int unsigned outstanding_writes();
    int unsigned count;
    count = 0;
    foreach (wr_busy[id]) count += wr_busy[id];
    return count;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $error("memory: %s", what);
  endtask

  function automatic longint delay(input int unsigned low, input int unsigned high);
    return longint'($urandom_range(high, low));
  endfunction

  // ==========================================================================
  // Port behaviour
  // ==========================================================================

  initial begin
    errors = 0;
    foreach (rd_busy[id]) rd_busy[id] = 1'b0;
    foreach (wr_busy[id]) wr_busy[id] = 1'b0;
  end

  always @(posedge i_clk) begin
    int unsigned ready_ids[$];
    int unsigned pick;
    la_t         la;
    line_t       merged;

    if (!i_rst_n) begin
      cycle        <= 0;
      o_rd_ready   <= 1'b0;
      o_wr_ready   <= 1'b0;
      o_fill_valid <= 1'b0;
      o_ack_valid  <= 1'b0;
      rd_hold_r    <= 1'b0;
      wr_hold_r    <= 1'b0;
      out_host                 = 0;
      out_stash                = 0;
      max_host                 = 0;
      max_stash                = 0;
      max_total                = 0;
      max_host_with_stash_full = 0;
      reads_total              = 0;
      max_writes               = 0;
      writes_total             = 0;
      reads_iso                = 0;
      writes_iso               = 0;
      foreach (rd_busy[id]) rd_busy[id] = 1'b0;
      foreach (wr_busy[id]) wr_busy[id] = 1'b0;
    end else begin
      cycle <= cycle + 1;

      // Valid with no ready: payload must hold
      if (rd_hold_r && (!i_rd_valid || i_rd !== rd_last_r))
        fail("read request changed before ready");
      if (wr_hold_r && (!i_wr_valid || i_wr !== wr_last_r)) fail("write-back changed before ready");
      if (!i_init_done && (i_rd_valid || i_wr_valid)) fail("memory request before o_init_done");
      rd_hold_r <= i_rd_valid && !o_rd_ready;
      rd_last_r <= i_rd;
      wr_hold_r <= i_wr_valid && !o_wr_ready;
      wr_last_r <= i_wr;

      // Read requests
      if (i_rd_valid && o_rd_ready) begin
        la = i_rd.la;
        if ($isunknown(i_rd)) fail("unknown read request");
        else if (slice_of_line(la) != SLICE_ID)
          fail($sformatf("read of line %h of slice %0d", la, slice_of_line(la)));
        else if (rd_busy[i_rd.id]) fail($sformatf("read id %0d reused while in flight", i_rd.id));
        else if (line_part.exists(la) && (i_rd.part != line_part[la] || i_rd.iso != line_iso[la]))
          fail($sformatf("read of line %h with partition %0d ISO %b, expected %0d %b", la,
                         i_rd.part, i_rd.iso, line_part[la], line_iso[la]));
        else begin
          reads_iso += i_rd.iso;
          rd_busy[i_rd.id] = 1'b1;
          rd_la[i_rd.id]   = la;
          rd_due[i_rd.id]  = cycle + delay(rd_delay_min, rd_delay_max);
          rd_cls[i_rd.id]  = stash_line.exists(la);
          if (verbose) $display("%0d: memory read %h id %0d", $time / 2, la, i_rd.id);
          reads_of[la] = reads_of.exists(la) ? reads_of[la] + 1 : 1;
          reads_total++;
          if (rd_cls[i_rd.id]) out_stash++;
          else out_host++;
          if (out_stash > max_stash) max_stash = out_stash;
          if (out_host > max_host) max_host = out_host;
          if (out_host + out_stash > max_total) max_total = out_host + out_stash;
          if (out_stash >= STASH_MSHRS && out_host > max_host_with_stash_full) begin
            max_host_with_stash_full = out_host;
          end
          if (out_stash > STASH_MSHRS)
            fail($sformatf("%0d stash-class reads in flight", out_stash));
        end
      end

      // Write-backs
      if (i_wr_valid && o_wr_ready) begin
        la = i_wr.la;
        if ($isunknown({i_wr.la, i_wr.id, i_wr.mask})) fail("unknown write-back");
        else if (slice_of_line(la) != SLICE_ID)
          fail($sformatf("write-back of line %h of slice %0d", la, slice_of_line(la)));
        else if (wr_busy[i_wr.id]) fail($sformatf("write id %0d reused while in flight", i_wr.id));
        else if (i_wr.mask == '0) fail($sformatf("write-back of line %h with no bytes", la));
        else if (line_part.exists(la) && (i_wr.part != line_part[la] || (i_wr.iso && !line_iso[la])))
          fail($sformatf("write-back of line %h with partition %0d ISO %b, line has %0d %b", la,
                         i_wr.part, i_wr.iso, line_part[la], line_iso[la]));
        else begin
          writes_iso += i_wr.iso;
          foreach (wr_busy[id]) begin
            if (wr_busy[id] && wr_req[id].la == la)
              fail($sformatf("two write-backs of line %h in flight", la));
          end
          wr_busy[i_wr.id] = 1'b1;
          wr_req[i_wr.id]  = i_wr;
          wr_due[i_wr.id]  = cycle + delay(wr_delay_min, wr_delay_max);
          wr_sent[i_wr.id] = $time;
          if (verbose)
            $display("%0d: memory write %h id %0d mask %h", $time / 2, la, i_wr.id, i_wr.mask);
          writes_of[la] = writes_of.exists(la) ? writes_of[la] + 1 : 1;
          writes_total++;
          if (outstanding_writes() > max_writes) max_writes = outstanding_writes();
          all_writes.push_back('{la: la, data: i_wr.data, mask: i_wr.mask,
                               err: wr_err.exists(la), sent: $time});
        end
      end

      // One fill a cycle, any due read
      o_fill_valid <= 1'b0;
      ready_ids.delete();
      foreach (rd_busy[id]) begin
        if (rd_busy[id] && rd_due[id] <= cycle && (!hold_fills || fill_let_go.exists(rd_la[id])))
          ready_ids.push_back(id);
      end
      if (ready_ids.size() != 0) begin
        pick = ready_ids[$urandom_range(ready_ids.size()-1)];
        la   = rd_la[pick];
        fill_let_go.delete(la);
        if (verbose) $display("%0d: fill %h id %0d", $time / 2, la, pick);
        o_fill_valid <= 1'b1;
        o_fill.id    <= MSHR_W'(pick);
        o_fill.data  <= peek(la);
        o_fill.err   <= rd_err.exists(la);
        rd_busy[pick] = 1'b0;
        if (rd_cls[pick]) out_stash--;
        else out_host--;
      end

      // One B a cycle, the bytes land with it
      o_ack_valid <= 1'b0;
      ready_ids.delete();
      if (!hold_acks || acks_let_go != 0)
        foreach (wr_busy[id]) if (wr_busy[id] && wr_due[id] <= cycle) ready_ids.push_back(id);
      if (ready_ids.size() != 0) begin
        if (hold_acks) acks_let_go--;
        pick = ready_ids[$urandom_range(ready_ids.size()-1)];
        la   = wr_req[pick].la;
        if (!wr_err.exists(la)) begin
          merged = peek(la);
          for (int unsigned byte_idx = 0; byte_idx < MASK_W; byte_idx++) begin
            if (wr_req[pick].mask[byte_idx])
              merged[8*byte_idx+:8] = wr_req[pick].data[8*byte_idx+:8];
          end
          mem[la] = merged;
        end
        write_log.push_back('{la: la, data: wr_req[pick].data, mask: wr_req[pick].mask,
                            err: wr_err.exists(la), sent: wr_sent[pick]});
        if (verbose) $display("%0d: ack %h id %0d", $time / 2, la, pick);
        o_ack_valid <= 1'b1;
        o_ack.id    <= WBB_W'(pick);
        o_ack.err   <= wr_err.exists(la);
        wr_busy[pick] = 1'b0;
      end

      o_rd_ready <= $urandom_range(99) < rd_ready_pct;
      o_wr_ready <= $urandom_range(99) < wr_ready_pct;
    end
  end

endmodule
