// ============================================================================
// hly_axi_host_bfm.sv : AXI4 host manager with model checks
// ============================================================================

module hly_axi_host_bfm
  import hly_axi_host_pkg::*;
  import hly_model_pkg::*;
  import hly_mem_img_pkg::mem_read_line;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned ID_W = 6
) (
    input logic i_clk,
    input logic i_rst_n,

    // Write address
    output logic              o_awvalid,
    input  logic              i_awready,
    output logic [  ID_W-1:0] o_awid,
    output logic [ADDR_W-1:0] o_awaddr,
    output logic [       7:0] o_awlen,
    output logic [       2:0] o_awsize,
    output logic [       1:0] o_awburst,
    output logic              o_awlock,
    output logic [       3:0] o_awcache,
    output logic [       2:0] o_awprot,
    output logic [       3:0] o_awqos,
    output logic [       1:0] o_awuser,

    // Write data
    output logic              o_wvalid,
    input  logic              i_wready,
    output logic [DATA_W-1:0] o_wdata,
    output logic [STRB_W-1:0] o_wstrb,
    output logic              o_wlast,

    // Write response
    input  logic            i_bvalid,
    output logic            o_bready,
    input  logic [ID_W-1:0] i_bid,
    input  logic [     1:0] i_bresp,

    // Read address
    output logic              o_arvalid,
    input  logic              i_arready,
    output logic [  ID_W-1:0] o_arid,
    output logic [ADDR_W-1:0] o_araddr,
    output logic [       7:0] o_arlen,
    output logic [       2:0] o_arsize,
    output logic [       1:0] o_arburst,
    output logic              o_arlock,
    output logic [       3:0] o_arcache,
    output logic [       2:0] o_arprot,
    output logic [       3:0] o_arqos,
    output logic [       1:0] o_aruser,

    // Read data
    input  logic              i_rvalid,
    output logic              o_rready,
    input  logic [  ID_W-1:0] i_rid,
    input  logic [DATA_W-1:0] i_rdata,
    input  logic [       1:0] i_rresp,
    input  logic              i_rlast
);

  localparam int unsigned IDS = 1 << ID_W;

  // ==========================================================================
  // Settings
  // ==========================================================================

  int unsigned max_reads = 16;
  int unsigned max_writes = 16;
  int unsigned rready_rate = 100;
  int unsigned bready_rate = 100;
  int unsigned addr_gap_rate = 0;
  int unsigned w_gap_rate = 0;
  int unsigned late_w_rate = 0;
  int unsigned late_w_cycles = 64;

  // ==========================================================================
  // State
  // ==========================================================================

  longint cycle = 0;
  int errors = 0;
  bit trace = $test$plusargs("TRACE_HOST");

  hly_axi_txn aw_queue[$];
  hly_axi_txn ar_queue[$];
  hly_axi_txn w_queue[$];
  hly_axi_txn b_pending[IDS][$];
  hly_axi_txn r_pending[IDS][$];

  int reads_open = 0;
  int writes_open = 0;

  // Counts behind max_reads and max_writes. A response block retires its
  // transaction with a nonblocking update, so a slot freed at a clock edge is
  // reused from the next edge whichever block the simulator runs first.
  int reads_issued = 0;
  int reads_retired = 0;
  int writes_issued = 0;
  int writes_retired = 0;

  longint reads_done = 0;
  longint writes_done = 0;
  longint read_beats = 0;
  longint resp_count[4] = '{0, 0, 0, 0};

  // The read whose last beat stopped inside a line
  hly_axi_txn open_line_txn;

  initial begin
    o_bready = 1'b0;
    o_rready = 1'b0;
  end

  function automatic void set_backpressure(int unsigned rready_percent,
                                           int unsigned bready_percent);
    rready_rate = rready_percent;
    bready_rate = bready_percent;
  endfunction

  function automatic void set_gaps(int unsigned addr_percent, int unsigned w_percent);
    addr_gap_rate = addr_percent;
    w_gap_rate    = w_percent;
  endfunction

  function automatic void set_late_w(int unsigned percent, int unsigned cycles);
    late_w_rate   = percent;
    late_w_cycles = cycles;
  endfunction

  function automatic void set_outstanding(int unsigned reads, int unsigned writes);
    max_reads  = reads;
    max_writes = writes;
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("host%0d @%0d: %s", PORT, cycle, msg);
  endfunction

  // Lines new to the model take their first value from the memory image
  function automatic void seed_lines();
    longint la;
    la = hly_model_next_unseeded();
    while (la >= 0) begin
      hly_model_line_seed(la, mem_read_line(addr_t'(la) << 6));
      la = hly_model_next_unseeded();
    end
  endfunction

  // ==========================================================================
  // Test interface
  // ==========================================================================

  function automatic void push(hly_axi_txn txn);
    if (txn.write) begin
      if (late_w_rate != 0 && pick(0, 99) < late_w_rate) txn.w_delay = pick(1, late_w_cycles);
      aw_queue.push_back(txn);
    end else begin
      ar_queue.push_back(txn);
    end
  endfunction

  function automatic int unsigned pending();
    return aw_queue.size() + ar_queue.size() + reads_open + writes_open;
  endfunction

  task automatic wait_done(hly_axi_txn txn);
    while (!txn.done) @(posedge i_clk);
  endtask

  task automatic wait_room(int unsigned depth);
    while (aw_queue.size() + ar_queue.size() >= depth) @(posedge i_clk);
  endtask

  task automatic wait_idle();
    while (pending() != 0) @(posedge i_clk);
  endtask

  // Blocking write and read for directed tests
  task automatic write(input addr_t addr, input bit [7:0] len, input bit [2:0] size,
                       input bit [1:0] burst, input bit [5:0] id, input bit [DATA_W-1:0] data[$],
                       input bit [STRB_W-1:0] strb[$], output bit [1:0] resp);
    hly_axi_txn txn;
    txn = make_burst(1'b1, addr, len, size, burst, id);
    for (int beat = 0; beat <= len && beat < data.size(); beat++) txn.wdata[beat] = data[beat];
    for (int beat = 0; beat <= len && beat < strb.size(); beat++) txn.wstrb[beat] = strb[beat];
    push(txn);
    wait_done(txn);
    resp = txn.resp[0];
  endtask

  task automatic read(input addr_t addr, input bit [7:0] len, input bit [2:0] size,
                      input bit [1:0] burst, input bit [5:0] id, output hly_axi_txn txn);
    txn = make_burst(1'b0, addr, len, size, burst, id);
    push(txn);
    wait_done(txn);
  endtask

  function automatic void report();
    $display("host%0d: %0d reads (%0d beats), %0d writes, OKAY %0d SLVERR %0d DECERR %0d", PORT,
             reads_done, read_beats, writes_done, resp_count[0], resp_count[2], resp_count[3]);
  endfunction

  // ==========================================================================
  // Write address
  // ==========================================================================

  hly_axi_txn aw_current;

  function automatic void aw_accepted(hly_axi_txn txn);
    txn.t_addr = cycle;
    if (trace) $display("host%0d @%0d: AW %s", PORT, cycle, txn.describe());
    if (txn.model_on) begin
      txn.handle = hly_model_aw(
          PORT,
          int'(txn.id),
          longint'(txn.addr),
          int'(txn.len),
          int'(txn.size),
          int'(txn.burst),
          int'(txn.lock),
          int'(txn.user),
          cycle
      );
      for (int beat = 0; beat < txn.wdata.size(); beat++) begin
        hly_model_w_beat(txn.handle, txn.wdata[beat], int'(txn.wstrb[beat]),
                         int'(beat == txn.wlast_beat));
      end
      hly_model_w_end(txn.handle);
      seed_lines();
    end
    b_pending[txn.id].push_back(txn);
  endfunction

  initial begin
    o_awvalid = 1'b0;
    o_awid    = '0;
    o_awaddr  = '0;
    o_awlen   = '0;
    o_awsize  = '0;
    o_awburst = '0;
    o_awlock  = 1'b0;
    o_awcache = '0;
    o_awprot  = '0;
    o_awqos   = '0;
    o_awuser  = '0;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_awvalid <= 1'b0;
    end else begin
      if (aw_current != null && i_awready) begin
        aw_accepted(aw_current);
        aw_current = null;
      end
      if (aw_current == null) begin
        if (aw_queue.size() != 0 && writes_issued - writes_retired < int'(max_writes) &&
            !(addr_gap_rate != 0 && pick(
                0, 99
            ) < addr_gap_rate)) begin
          aw_current = aw_queue.pop_front();
          writes_open++;
          writes_issued++;
          o_awid    <= ID_W'(aw_current.id);
          o_awaddr  <= aw_current.addr;
          o_awlen   <= aw_current.len;
          o_awsize  <= aw_current.size;
          o_awburst <= aw_current.burst;
          o_awlock  <= aw_current.lock;
          o_awcache <= 4'(pick(0, 15));
          o_awprot  <= 3'(pick(0, 7));
          o_awqos   <= 4'(pick(0, 15));
          o_awuser  <= aw_current.user;
          w_queue.push_back(aw_current);
        end
        o_awvalid <= aw_current != null;
      end
    end
  end

  // ==========================================================================
  // Write data
  // ==========================================================================

  // W follows AW order and may be presented before its AW is accepted. A
  // delayed transaction holds the beats of every later one behind it, while
  // reads go on.
  hly_axi_txn w_current;
  int w_beat = 0;
  int w_hold = 0;

  initial begin
    o_wvalid = 1'b0;
    o_wdata  = '0;
    o_wstrb  = '0;
    o_wlast  = 1'b0;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wvalid <= 1'b0;
    end else if (!(o_wvalid && !i_wready)) begin
      if (o_wvalid) begin
        w_current.w_sent++;
        w_beat++;
        if (w_beat == w_current.wdata.size()) begin
          void'(w_queue.pop_front());
          w_current = null;
        end
      end
      if (w_current == null && w_queue.size() != 0) begin
        w_current = w_queue[0];
        w_beat    = 0;
        w_hold    = w_current.w_delay;
      end
      if (w_current != null && w_hold > 0) begin
        w_hold--;
        o_wvalid <= 1'b0;
      end else if (w_current != null && !(w_gap_rate != 0 && pick(0, 99) < w_gap_rate)) begin
        o_wvalid <= 1'b1;
        o_wdata  <= w_current.wdata[w_beat];
        o_wstrb  <= w_current.wstrb[w_beat];
        o_wlast  <= (w_beat == w_current.wlast_beat);
      end else begin
        o_wvalid <= 1'b0;
        o_wlast  <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Write response
  // ==========================================================================

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    o_bready <= (bready_rate >= 100) || (pick(0, 99) < bready_rate);

    if (i_rst_n && $isunknown(i_bvalid)) fail("BVALID unknown");
    if (i_rst_n && i_bvalid === 1'b1 && o_bready) begin
      hly_axi_txn txn;
      if ($isunknown({i_bid, i_bresp})) begin
        fail($sformatf("B with unknown BID or BRESP (%b, %b)", i_bid, i_bresp));
      end else if (b_pending[i_bid].size() == 0) begin
        fail($sformatf("B for ID %0d with no write outstanding", i_bid));
      end else begin
        txn = b_pending[i_bid].pop_front();
        if (trace) $display("host%0d @%0d: B %0d for %s", PORT, cycle, i_bresp, txn.describe());
        txn.t_done = cycle;
        txn.resp.push_back(i_bresp);
        resp_count[i_bresp]++;
        if (txn.w_sent != txn.wdata.size()) begin
          fail($sformatf(
               "B before the last W beat (%0d of %0d sent) of %s",
               txn.w_sent,
               txn.wdata.size(),
               txn.describe()
               ));
        end
        if (txn.model_on && hly_model_b(txn.handle, int'(i_bresp), cycle) != 0) begin
          fail(hly_model_msg());
        end
        txn.done = 1'b1;
        writes_open--;
        writes_retired <= writes_retired + 1;
        writes_done++;
      end
    end
  end

  // ==========================================================================
  // Read address
  // ==========================================================================

  hly_axi_txn ar_current;

  function automatic void ar_accepted(hly_axi_txn txn);
    txn.t_addr = cycle;
    if (trace) $display("host%0d @%0d: AR %s", PORT, cycle, txn.describe());
    if (txn.model_on) begin
      txn.handle = hly_model_ar(
          PORT,
          int'(txn.id),
          longint'(txn.addr),
          int'(txn.len),
          int'(txn.size),
          int'(txn.burst),
          int'(txn.lock),
          int'(txn.user),
          cycle
      );
      seed_lines();
    end
    r_pending[txn.id].push_back(txn);
  endfunction

  initial begin
    o_arvalid = 1'b0;
    o_arid    = '0;
    o_araddr  = '0;
    o_arlen   = '0;
    o_arsize  = '0;
    o_arburst = '0;
    o_arlock  = 1'b0;
    o_arcache = '0;
    o_arprot  = '0;
    o_arqos   = '0;
    o_aruser  = '0;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_arvalid <= 1'b0;
    end else begin
      if (ar_current != null && i_arready) begin
        ar_accepted(ar_current);
        ar_current = null;
      end
      if (ar_current == null) begin
        if (ar_queue.size() != 0 && reads_issued - reads_retired < int'(max_reads) &&
            !(addr_gap_rate != 0 && pick(
                0, 99
            ) < addr_gap_rate)) begin
          ar_current = ar_queue.pop_front();
          reads_open++;
          reads_issued++;
          o_arid    <= ID_W'(ar_current.id);
          o_araddr  <= ar_current.addr;
          o_arlen   <= ar_current.len;
          o_arsize  <= ar_current.size;
          o_arburst <= ar_current.burst;
          o_arlock  <= ar_current.lock;
          o_arcache <= 4'(pick(0, 15));
          o_arprot  <= 3'(pick(0, 7));
          o_arqos   <= 4'(pick(0, 15));
          o_aruser  <= ar_current.user;
        end
        o_arvalid <= ar_current != null;
      end
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  function automatic bit same_line_next(hly_axi_txn txn, int beat);
    addr_t this_addr;
    addr_t next_addr;
    if (txn.burst == BURST_FIXED || beat >= int'(txn.len)) return 1'b0;
    this_addr = beat_addr(txn.addr, txn.len, txn.size, txn.burst, beat);
    next_addr = beat_addr(txn.addr, txn.len, txn.size, txn.burst, beat + 1);
    return this_addr[ADDR_W-1:6] == next_addr[ADDR_W-1:6];
  endfunction

  always @(posedge i_clk) begin
    o_rready <= (rready_rate >= 100) || (pick(0, 99) < rready_rate);

    if (i_rst_n && $isunknown(i_rvalid)) fail("RVALID unknown");
    if (i_rst_n && i_rvalid === 1'b1 && o_rready) begin
      hly_axi_txn txn;
      int beat;
      if ($isunknown({i_rid, i_rresp, i_rlast})) begin
        fail($sformatf("R with unknown RID, RRESP or RLAST (%b, %b, %b)", i_rid, i_rresp, i_rlast));
      end else if (r_pending[i_rid].size() == 0) begin
        fail($sformatf("R for ID %0d with no read outstanding", i_rid));
      end else begin
        txn  = r_pending[i_rid][0];
        beat = txn.beats_seen;
        if (open_line_txn != null && open_line_txn != txn) begin
          fail($sformatf(
               "R of ID %0d interleaved inside a line of %s at beat %0d",
               i_rid,
               open_line_txn.describe(),
               open_line_txn.beats_seen
               ));
        end
        if (beat == 0) txn.t_first = cycle;
        if (trace)
          $display(
              "host%0d @%0d: R beat %0d resp %0d data %h for %s",
              PORT,
              cycle,
              beat,
              i_rresp,
              i_rdata,
              txn.describe()
          );
        if (i_rlast !== (beat == int'(txn.len))) begin
          fail($sformatf("RLAST %b on beat %0d of %s", i_rlast, beat, txn.describe()));
        end
        txn.resp.push_back(i_rresp);
        txn.rdata.push_back(i_rdata);
        resp_count[i_rresp]++;
        read_beats++;
        if (txn.model_on && hly_model_r_beat(
                txn.handle, beat, i_rdata, int'(i_rresp), cycle
            ) != 0) begin
          fail(hly_model_msg());
        end
        txn.beats_seen++;
        open_line_txn = same_line_next(txn, beat) ? txn : null;
        if (i_rlast || beat >= int'(txn.len)) begin
          void'(r_pending[i_rid].pop_front());
          if (txn.model_on) hly_model_r_end(txn.handle, cycle);
          txn.t_done = cycle;
          txn.done = 1'b1;
          open_line_txn = null;
          reads_open--;
          reads_retired <= reads_retired + 1;
          reads_done++;
        end
      end
    end
  end

  // ==========================================================================
  // Reset
  // ==========================================================================

  // Drop every queued and open transaction, for a reset of the block. The
  // dropped ones are marked done with no response.
  function automatic void flush();
    foreach (aw_queue[i]) aw_queue[i].done = 1'b1;
    foreach (ar_queue[i]) ar_queue[i].done = 1'b1;
    foreach (w_queue[i]) w_queue[i].done = 1'b1;
    for (int id = 0; id < IDS; id++) begin
      foreach (b_pending[id][i]) b_pending[id][i].done = 1'b1;
      foreach (r_pending[id][i]) r_pending[id][i].done = 1'b1;
      b_pending[id].delete();
      r_pending[id].delete();
    end
    if (ar_current != null) ar_current.done = 1'b1;
    aw_queue.delete();
    ar_queue.delete();
    w_queue.delete();
    aw_current    = null;
    ar_current    = null;
    w_current     = null;
    open_line_txn = null;
    reads_open    = 0;
    writes_open   = 0;
    reads_issued  = reads_retired;
    writes_issued = writes_retired;
  endfunction

endmodule
