// ============================================================================
// hly_mem_bfm.sv : AXI4 memory controller model for the memory ports
// ============================================================================

module hly_mem_bfm
  import hly_mem_img_pkg::*;
#(
    parameter int unsigned ID_W    = 7,
    parameter int unsigned DATA_W  = 512,
    parameter int unsigned LATENCY = 54,
    parameter int unsigned PORT    = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Write address
    input  logic            i_awvalid,
    output logic            o_awready,
    input  logic [ID_W-1:0] i_awid,
    input  logic [    39:0] i_awaddr,
    input  logic [     7:0] i_awlen,
    input  logic [     2:0] i_awsize,
    input  logic [     1:0] i_awburst,

    // Write data
    input  logic                i_wvalid,
    output logic                o_wready,
    input  logic [  DATA_W-1:0] i_wdata,
    input  logic [DATA_W/8-1:0] i_wstrb,
    input  logic                i_wlast,

    // Write response
    output logic            o_bvalid,
    input  logic            i_bready,
    output logic [ID_W-1:0] o_bid,
    output logic [     1:0] o_bresp,

    // Read address
    input  logic            i_arvalid,
    output logic            o_arready,
    input  logic [ID_W-1:0] i_arid,
    input  logic [    39:0] i_araddr,
    input  logic [     7:0] i_arlen,
    input  logic [     2:0] i_arsize,
    input  logic [     1:0] i_arburst,

    // Read data
    output logic              o_rvalid,
    input  logic              i_rready,
    output logic [  ID_W-1:0] o_rid,
    output logic [DATA_W-1:0] o_rdata,
    output logic [       1:0] o_rresp,
    output logic              o_rlast
);

  // ==========================================================================
  // Types and limits
  // ==========================================================================

  localparam int unsigned BYTES = DATA_W / 8;
  localparam int unsigned MAX_OUTSTANDING = 256;
  localparam int unsigned W_BUFFER_BEATS = 1024;

  localparam logic [1:0] BURST_FIXED = 2'd0;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [1:0] BURST_WRAP = 2'd2;

  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;

  typedef struct {
    logic [ID_W-1:0] id;
    mem_addr_t       addr;
    logic [7:0]      len;
    logic [2:0]      size;
    logic [1:0]      burst;
    logic [1:0]      resp;
    longint unsigned due;
    longint unsigned serial;
    int unsigned     beat;
  } txn_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [BYTES-1:0]  strb;
    logic              last;
  } wbeat_t;

  typedef struct {
    mem_addr_t  lo;
    mem_addr_t  hi;
    logic [1:0] resp;
  } range_t;

  // ==========================================================================
  // Settings
  // ==========================================================================

  int unsigned ready_rate = 100;
  int unsigned err_rate = 0;
  logic [1:0] err_rate_resp = RESP_SLVERR;
  int unsigned latency = LATENCY;
  int unsigned latency_jitter = 0;
  range_t rd_err_ranges[$];
  range_t wr_err_ranges[$];
  range_t rd_hold_ranges[$];
  range_t wr_hold_ranges[$];

  // ==========================================================================
  // Counters
  // ==========================================================================

  longint unsigned rd_count = 0;
  longint unsigned wr_count = 0;
  longint unsigned rd_beat_count = 0;
  longint unsigned wr_beat_count = 0;
  longint unsigned rd_err_count = 0;
  longint unsigned wr_err_count = 0;
  longint unsigned wr_err_beat_count = 0;
  int unsigned max_rd_outstanding = 0;
  int unsigned max_wr_outstanding = 0;

  // ==========================================================================
  // State
  // ==========================================================================

  longint unsigned cycle = 0;
  longint unsigned next_serial = 0;

  txn_t rd_pending[$];
  txn_t aw_pending[$];
  txn_t b_pending[$];
  wbeat_t w_buffer[$];
  logic [DATA_W-1:0] rd_data[longint unsigned];

  txn_t r_txn;
  bit r_active;
  bit r_valid;
  bit b_valid;
  bit ar_ready;
  bit aw_ready;
  bit w_ready;

  // ==========================================================================
  // Control from tests
  // ==========================================================================

  function automatic void set_ready_rate(int unsigned percent);
    ready_rate = (percent > 100) ? 100 : percent;
  endfunction

  function automatic void set_rd_err_range(mem_addr_t lo, mem_addr_t hi, logic [1:0] resp);
    range_t range;
    range.lo   = lo;
    range.hi   = hi;
    range.resp = resp;
    rd_err_ranges.push_back(range);
  endfunction

  function automatic void set_wr_err_range(mem_addr_t lo, mem_addr_t hi, logic [1:0] resp);
    range_t range;
    range.lo   = lo;
    range.hi   = hi;
    range.resp = resp;
    wr_err_ranges.push_back(range);
  endfunction

  function automatic void clear_err_ranges();
    rd_err_ranges.delete();
    wr_err_ranges.delete();
  endfunction

  // Every transaction, read or write, fails with this probability
  function automatic void set_err_rate(int unsigned percent, logic [1:0] resp);
    err_rate      = (percent > 100) ? 100 : percent;
    err_rate_resp = resp;
  endfunction

  // Cycles from a request's handshake to its first response handshake
  function automatic void set_latency(int unsigned cycles);
    latency = cycles;
  endfunction

  // Extra random latency of 0 to cycles on each transaction
  function automatic void set_latency_jitter(int unsigned cycles);
    latency_jitter = cycles;
  endfunction

  // Held transactions are accepted and not answered until released, and they
  // keep later transactions of their ID waiting behind them.
  function automatic void set_rd_hold_range(mem_addr_t lo, mem_addr_t hi);
    range_t range;
    range.lo   = lo;
    range.hi   = hi;
    range.resp = RESP_OKAY;
    rd_hold_ranges.push_back(range);
  endfunction

  function automatic void set_wr_hold_range(mem_addr_t lo, mem_addr_t hi);
    range_t range;
    range.lo   = lo;
    range.hi   = hi;
    range.resp = RESP_OKAY;
    wr_hold_ranges.push_back(range);
  endfunction

  function automatic void set_rd_hold(bit on);
    rd_hold_ranges.delete();
    if (on) set_rd_hold_range('0, '1);
  endfunction

  function automatic void set_wr_hold(bit on);
    wr_hold_ranges.delete();
    if (on) set_wr_hold_range('0, '1);
  endfunction

  function automatic void clear_holds();
    rd_hold_ranges.delete();
    wr_hold_ranges.delete();
  endfunction

  function automatic longint unsigned get_rd_count();
    return rd_count;
  endfunction

  function automatic longint unsigned get_wr_count();
    return wr_count;
  endfunction

  function automatic int unsigned get_rd_outstanding();
    return rd_pending.size() + (r_active ? 1 : 0);
  endfunction

  function automatic int unsigned get_wr_outstanding();
    return aw_pending.size() + b_pending.size() + (b_valid ? 1 : 0);
  endfunction

  function automatic void print_stats();
    $display("mem_bfm%0d: reads %0d (%0d beats, %0d errors, %0d max in flight)", PORT, rd_count,
             rd_beat_count, rd_err_count, max_rd_outstanding);
    $display("mem_bfm%0d: writes %0d (%0d beats, %0d errors, %0d max in flight)", PORT, wr_count,
             wr_beat_count, wr_err_count, max_wr_outstanding);
  endfunction

  // ==========================================================================
  // Write log for data checks
  // ==========================================================================

  // Beats written to the image, one line word each, kept while log_writes is
  // set for the testbench to check and drain
  typedef struct {
    mem_addr_t         addr;
    logic [DATA_W-1:0] data;
    logic [BYTES-1:0]  strb;
  } logged_t;

  bit log_writes = 1'b0;
  logged_t write_log[$];

  // ==========================================================================
  // Burst arithmetic
  // ==========================================================================

  function automatic mem_addr_t beat_addr(txn_t txn, int unsigned beat);
    mem_addr_t nbytes;
    mem_addr_t aligned;
    mem_addr_t total;
    mem_addr_t wrap_base;
    nbytes  = mem_addr_t'(1) << txn.size;
    aligned = txn.addr & ~(nbytes - 1);
    case (txn.burst)
      BURST_FIXED: return txn.addr;
      BURST_WRAP: begin
        total     = nbytes * (mem_addr_t'(txn.len) + 1);
        wrap_base = txn.addr & ~(total - 1);
        return wrap_base + ((aligned + nbytes * mem_addr_t'(beat) - wrap_base) & (total - 1));
      end
      default:     return (beat == 0) ? txn.addr : aligned + nbytes * mem_addr_t'(beat);
    endcase
  endfunction

  // Lowest and highest byte the burst touches
  function automatic void burst_span(txn_t txn, output mem_addr_t lo, output mem_addr_t hi);
    mem_addr_t nbytes;
    mem_addr_t aligned;
    mem_addr_t total;
    nbytes  = mem_addr_t'(1) << txn.size;
    aligned = txn.addr & ~(nbytes - 1);
    case (txn.burst)
      BURST_FIXED: begin
        lo = txn.addr;
        hi = aligned + nbytes - 1;
      end
      BURST_WRAP: begin
        total = nbytes * (mem_addr_t'(txn.len) + 1);
        lo    = txn.addr & ~(total - 1);
        hi    = lo + total - 1;
      end
      default: begin
        lo = txn.addr;
        hi = aligned + nbytes * (mem_addr_t'(txn.len) + 1) - 1;
      end
    endcase
  endfunction

  function automatic bit crosses_4k(mem_addr_t addr, logic [7:0] len, logic [2:0] size,
                                    logic [1:0] burst);
    mem_addr_t last;
    mem_addr_t nbytes;
    if (burst != BURST_INCR) return 1'b0;
    nbytes = mem_addr_t'(1) << size;
    last   = (addr & ~(nbytes - 1)) + nbytes * (mem_addr_t'(len) + 1) - 1;
    return addr[39:12] != last[39:12];
  endfunction

  function automatic bit burst_legal(mem_addr_t addr, logic [7:0] len, logic [2:0] size,
                                     logic [1:0] burst);
    if ((1 << size) > BYTES) return 1'b0;
    if (burst == 2'd3) return 1'b0;
    if (burst == BURST_WRAP) begin
      if (!(len inside {8'd1, 8'd3, 8'd7, 8'd15})) return 1'b0;
      if ((addr & ((mem_addr_t'(1) << size) - 1)) != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit in_ranges(txn_t txn, ref range_t ranges[$], output logic [1:0] resp);
    mem_addr_t lo;
    mem_addr_t hi;
    burst_span(txn, lo, hi);
    foreach (ranges[i]) begin
      if (lo <= ranges[i].hi && hi >= ranges[i].lo) begin
        resp = ranges[i].resp;
        return 1'b1;
      end
    end
    resp = RESP_OKAY;
    return 1'b0;
  endfunction

  function automatic logic [1:0] pick_resp(txn_t txn, ref range_t ranges[$]);
    logic [1:0] resp;
    if (in_ranges(txn, ranges, resp)) return resp;
    if (err_rate != 0 && $urandom_range(99) < err_rate) return err_rate_resp;
    return RESP_OKAY;
  endfunction

  function automatic longint unsigned due_cycle();
    longint unsigned extra;
    extra = (latency_jitter == 0) ? 0 : longint'($urandom_range(latency_jitter));
    // The response handshake can first happen `latency` cycles after the request's
    return cycle + ((latency > 0) ? longint'(latency) - 1 : 0) + extra;
  endfunction

  // Oldest-of-its-ID transactions that are due and not held, one picked at
  // random, so that responses of different IDs overtake each other.
  function automatic int pick_ready(ref txn_t queue[$], ref range_t holds[$]);
    int candidates[$];
    bit seen[logic [ID_W-1:0]];
    logic [1:0] unused_resp;
    foreach (queue[i]) begin
      if (seen.exists(queue[i].id)) continue;
      seen[queue[i].id] = 1'b1;
      if (queue[i].due <= cycle && !in_ranges(queue[i], holds, unused_resp)) begin
        candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  // ==========================================================================
  // Transaction handling
  // ==========================================================================

  function automatic longint unsigned data_key(longint unsigned serial, int unsigned beat);
    return serial * 256 + longint'(beat);
  endfunction

  // Reads take their data from the image at acceptance, so a read sees every
  // write whose data was accepted before it and none after it.
  function automatic void accept_read();
    txn_t txn;
    mem_addr_t word;
    logic [DATA_W-1:0] data;
    txn.id     = i_arid;
    txn.addr   = i_araddr;
    txn.len    = i_arlen;
    txn.size   = i_arsize;
    txn.burst  = i_arburst;
    txn.serial = next_serial++;
    txn.beat   = 0;
    txn.due    = due_cycle();
    txn.resp   = pick_resp(txn, rd_err_ranges);
    for (int unsigned beat = 0; beat <= txn.len; beat++) begin
      word = beat_addr(txn, beat) & ~(mem_addr_t'(BYTES) - 1);
      for (int unsigned lane = 0; lane < BYTES; lane++) begin
        data[8*lane+:8] = (txn.resp == RESP_OKAY) ? mem_read_byte(word + mem_addr_t'(lane)) :
            8'($urandom);
      end
      rd_data[data_key(txn.serial, beat)] = data;
    end
    rd_count++;
    if (txn.resp != RESP_OKAY) rd_err_count++;
    rd_pending.push_back(txn);
    if (get_rd_outstanding() > max_rd_outstanding) max_rd_outstanding = get_rd_outstanding();
  endfunction

  function automatic void accept_write_addr();
    txn_t txn;
    txn.id     = i_awid;
    txn.addr   = i_awaddr;
    txn.len    = i_awlen;
    txn.size   = i_awsize;
    txn.burst  = i_awburst;
    txn.serial = next_serial++;
    txn.beat   = 0;
    txn.due    = 0;
    txn.resp   = pick_resp(txn, wr_err_ranges);
    wr_count++;
    if (txn.resp != RESP_OKAY) begin
      wr_err_count++;
      wr_err_beat_count += longint'(txn.len) + 1;
    end
    aw_pending.push_back(txn);
    if (get_wr_outstanding() > max_wr_outstanding) max_wr_outstanding = get_wr_outstanding();
  endfunction

  // Pair buffered W beats with their AW. A write answered with an error
  // loses its data, as a failed write to the device would.
  function automatic void apply_write_beats();
    wbeat_t      wbeat;
    mem_addr_t   addr;
    mem_addr_t   word;
    mem_addr_t   nbytes;
    int unsigned first_lane;
    int unsigned last_lane;
    logged_t     logged;
    while (aw_pending.size() != 0 && w_buffer.size() != 0) begin
      wbeat       = w_buffer.pop_front();
      addr        = beat_addr(aw_pending[0], aw_pending[0].beat);
      word        = addr & ~(mem_addr_t'(BYTES) - 1);
      nbytes      = mem_addr_t'(1) << aw_pending[0].size;
      first_lane  = int'(addr - word);
      last_lane   = int'(((addr & ~(nbytes - 1)) - word) + nbytes - 1);
      logged.addr = word;
      logged.data = wbeat.data;
      logged.strb = '0;
      for (int unsigned lane = 0; lane < BYTES; lane++) begin
        if (!wbeat.strb[lane]) continue;
        if (lane < first_lane || lane > last_lane) begin
          $error("mem_bfm%0d: WSTRB lane %0d outside the transfer at 0x%010h size %0d", PORT, lane,
                 addr, aw_pending[0].size);
        end else if (aw_pending[0].resp == RESP_OKAY) begin
          mem_write_byte(word + mem_addr_t'(lane), wbeat.data[8*lane+:8]);
          logged.strb[lane] = 1'b1;
        end
      end
      if (log_writes && logged.strb != '0) write_log.push_back(logged);
      if (wbeat.last != (aw_pending[0].beat == int'(aw_pending[0].len))) begin
        $error("mem_bfm%0d: WLAST %0b on beat %0d of a write of %0d beats (id 0x%0h)", PORT,
               wbeat.last, aw_pending[0].beat, aw_pending[0].len + 1, aw_pending[0].id);
      end
      wr_beat_count++;
      if (aw_pending[0].beat == int'(aw_pending[0].len)) begin
        aw_pending[0].due = due_cycle();
        b_pending.push_back(aw_pending.pop_front());
      end else begin
        aw_pending[0].beat++;
      end
    end
  endfunction

  // ==========================================================================
  // Channels
  // ==========================================================================

  initial begin
    o_rvalid  = 1'b0;
    o_rlast   = 1'b0;
    o_bvalid  = 1'b0;
    o_arready = 1'b0;
    o_awready = 1'b0;
    o_wready  = 1'b0;
  end

  always @(posedge i_clk) begin
    int pick;
    if (!i_rst_n) begin
      rd_pending.delete();
      aw_pending.delete();
      b_pending.delete();
      w_buffer.delete();
      rd_data.delete();
      r_active = 1'b0;
      r_valid  = 1'b0;
      b_valid  = 1'b0;
      ar_ready = 1'b0;
      aw_ready = 1'b0;
      w_ready  = 1'b0;
      o_rvalid  <= 1'b0;
      o_rlast   <= 1'b0;
      o_bvalid  <= 1'b0;
      o_arready <= 1'b0;
      o_awready <= 1'b0;
      o_wready  <= 1'b0;
    end else begin
      cycle++;

      // Requests
      if (i_awvalid && aw_ready) accept_write_addr();
      if (i_wvalid && w_ready) begin
        w_buffer.push_back('{data: i_wdata, strb: i_wstrb, last: i_wlast});
      end
      apply_write_beats();
      if (i_arvalid && ar_ready) accept_read();

      // Read data
      if (r_valid && i_rready) begin
        rd_data.delete(data_key(r_txn.serial, r_txn.beat));
        rd_beat_count++;
        if (r_txn.beat == int'(r_txn.len)) r_active = 1'b0;
        else r_txn.beat++;
        r_valid = 1'b0;
      end
      if (!r_valid && !r_active) begin
        pick = pick_ready(rd_pending, rd_hold_ranges);
        if (pick >= 0) begin
          r_txn = rd_pending[pick];
          rd_pending.delete(pick);
          r_active = 1'b1;
        end
      end
      if (!r_valid && r_active) begin
        r_valid = 1'b1;
        o_rid   <= r_txn.id;
        o_rdata <= rd_data[data_key(r_txn.serial, r_txn.beat)];
        o_rresp <= r_txn.resp;
        o_rlast <= (r_txn.beat == int'(r_txn.len));
      end
      o_rvalid <= r_valid;

      // Write responses
      if (b_valid && i_bready) b_valid = 1'b0;
      if (!b_valid) begin
        pick = pick_ready(b_pending, wr_hold_ranges);
        if (pick >= 0) begin
          b_valid = 1'b1;
          o_bid   <= b_pending[pick].id;
          o_bresp <= b_pending[pick].resp;
          b_pending.delete(pick);
        end
      end
      o_bvalid <= b_valid;

      // Backpressure
      ar_ready = get_rd_outstanding() < MAX_OUTSTANDING && $urandom_range(99) < ready_rate;
      aw_ready = get_wr_outstanding() < MAX_OUTSTANDING && $urandom_range(99) < ready_rate;
      w_ready  = w_buffer.size() < W_BUFFER_BEATS && $urandom_range(99) < ready_rate;
      o_arready <= ar_ready;
      o_awready <= aw_ready;
      o_wready  <= w_ready;
    end
  end

  // ==========================================================================
  // Protocol checks on the manager
  // ==========================================================================

  logic ar_legal;
  logic aw_legal;
  logic ar_cross;
  logic aw_cross;

  assign ar_legal = burst_legal(i_araddr, i_arlen, i_arsize, i_arburst);
  assign aw_legal = burst_legal(i_awaddr, i_awlen, i_awsize, i_awburst);
  assign ar_cross = crosses_4k(i_araddr, i_arlen, i_arsize, i_arburst);
  assign aw_cross = crosses_4k(i_awaddr, i_awlen, i_awsize, i_awburst);

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_arvalid, i_awvalid, i_wvalid, i_rready, i_bready}
  ))
  else $error("mem_bfm%0d: X on a valid or ready", PORT);

  a_ar_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arvalid |-> !$isunknown(
      {i_arid, i_araddr, i_arlen, i_arsize, i_arburst}
  ))
  else $error("mem_bfm%0d: X on AR", PORT);

  a_aw_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_awvalid |-> !$isunknown(
      {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst}
  ))
  else $error("mem_bfm%0d: X on AW", PORT);

  a_w_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wvalid |-> !$isunknown(
      {i_wstrb, i_wlast}
  ))
  else $error("mem_bfm%0d: X on W", PORT);

  // A reset of one edge is released at that edge, so the disable condition
  // no longer holds when its attempt starts. The sampled reset in these
  // antecedents lets a valid drop at that edge.
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_arvalid && !o_arready |=> i_arvalid && $stable(
      {i_arid, i_araddr, i_arlen, i_arsize, i_arburst}
  ))
  else $error("mem_bfm%0d: AR dropped or changed before AREADY", PORT);

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_awvalid && !o_awready |=> i_awvalid && $stable(
      {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst}
  ))
  else $error("mem_bfm%0d: AW dropped or changed before AWREADY", PORT);

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_wvalid && !o_wready |=> i_wvalid && $stable(
      {i_wdata, i_wstrb, i_wlast}
  ))
  else $error("mem_bfm%0d: W dropped or changed before WREADY", PORT);

  a_ar_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arvalid |-> ar_legal)
  else
    $error(
        "mem_bfm%0d: illegal AR burst 0x%010h len %0d size %0d burst %0d",
        PORT,
        i_araddr,
        i_arlen,
        i_arsize,
        i_arburst
    );

  a_aw_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_awvalid |-> aw_legal)
  else
    $error(
        "mem_bfm%0d: illegal AW burst 0x%010h len %0d size %0d burst %0d",
        PORT,
        i_awaddr,
        i_awlen,
        i_awsize,
        i_awburst
    );

  a_ar_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arvalid |-> !ar_cross)
  else $error("mem_bfm%0d: AR at 0x%010h len %0d crosses 4 KiB", PORT, i_araddr, i_arlen);

  a_aw_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_awvalid |-> !aw_cross)
  else $error("mem_bfm%0d: AW at 0x%010h len %0d crosses 4 KiB", PORT, i_awaddr, i_awlen);

endmodule
