// ============================================================================
// hly_xbar.sv : source-to-slice request and response crossbar
// ============================================================================

module hly_xbar
  import hly_pkg::*;
#(
    parameter int unsigned SLICES      = FULL_SLICES,
    parameter int unsigned SETS        = FULL_SETS,
    parameter int unsigned SRC_DEPTH   = 2,
    parameter int unsigned QUEUE_DEPTH = 4,
    parameter int unsigned WDATA_DEPTH = 2,
    parameter int unsigned RSP_DEPTH   = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input age_t i_age_limit,

    // Source requests
    input  logic     [SOURCES-1:0] i_req_valid,
    input  hly_req_t [SOURCES-1:0] i_req,
    output logic     [SOURCES-1:0] o_req_ready,

    // Host class to slices
    output logic     [SLICES-1:0] o_host_valid,
    output hly_req_t [SLICES-1:0] o_host_req,
    input  logic     [SLICES-1:0] i_host_ready,

    // Stash class to slices
    output logic     [SLICES-1:0] o_stash_valid,
    output hly_req_t [SLICES-1:0] o_stash_req,
    input  logic     [SLICES-1:0] i_stash_ready,

    // Slice responses
    input  logic     [SLICES-1:0] i_slc_rsp_valid,
    input  hly_rsp_t [SLICES-1:0] i_slc_rsp,
    output logic     [SLICES-1:0] o_slc_rsp_ready,

    // Responses to sources
    output logic     [    SOURCES-1:0] o_rsp_valid,
    output hly_rsp_t [      HOSTS-1:0] o_rsp,
    output hly_ack_t [STASH_PORTS-1:0] o_stash_rsp
);

  localparam int unsigned SB = $clog2(SLICES);
  localparam int unsigned XB = $clog2(SETS);
  localparam int unsigned SLICE_W = (SLICES > 1) ? $clog2(SLICES) : 1;
  localparam int unsigned HIDX_W = $clog2(HOSTS);
  localparam int unsigned SIDX_W = (STASH_PORTS > 1) ? $clog2(STASH_PORTS) : 1;
  localparam int unsigned RIDX_W = $clog2((SLICES > 1) ? SLICES : 2);

  typedef logic [SLICE_W-1:0] slice_t;

  typedef struct packed {
    slice_t   slice;
    hly_req_t req;
  } src_entry_t;

  // Slice queue entry
  typedef struct packed {
    src_t    src;
    tag_t    tag;
    hly_op_e op;
    la_t     la;
    part_t   part;
    logic    nt;
    logic    iso;
  } cmd_t;

  typedef struct packed {
    mask_t mask;
    line_t data;
  } wdata_t;

  function automatic logic carries_data(hly_op_e op);
    return (op == OP_WRITE) || (op == OP_BYP_WRITE);
  endfunction

  // Reads carry a full mask
  function automatic hly_req_t req_of(cmd_t cmd, wdata_t wdata);
    hly_req_t req;
    req.src  = cmd.src;
    req.tag  = cmd.tag;
    req.op   = cmd.op;
    req.la   = cmd.la;
    req.part = cmd.part;
    req.nt   = cmd.nt;
    req.iso  = cmd.iso;
    req.mask = carries_data(cmd.op) ? wdata.mask : '1;
    req.data = carries_data(cmd.op) ? wdata.data : '0;
    return req;
  endfunction

  // Slice of a line
  function automatic slice_t slice_hash(la_t la);
    slice_t hash;
    hash = '0;
    for (int bit_idx = 0; bit_idx < int'(SB); bit_idx++) begin
      hash[bit_idx] = la[bit_idx];
    end
    for (int bit_idx = int'(SB + XB); bit_idx < int'(LA_W); bit_idx++) begin
      if (SB != 0) begin
        hash[(bit_idx-int'(SB+XB))%int'(SB)] ^= la[bit_idx];
      end
    end
    return hash;
  endfunction

  // ==========================================================================
  // Source input registers
  // ==========================================================================

  logic       [SOURCES-1:0] src_valid;
  src_entry_t [SOURCES-1:0] src_head;
  logic       [SOURCES-1:0] src_pop;

  for (genvar src = 0; src < SOURCES; src++) begin : g_src
    src_entry_t entry;

    assign entry.slice = slice_hash(i_req[src].la);
    assign entry.req   = i_req[src];

    hly_fifo #(
        .T     (src_entry_t),
        .DEPTH (SRC_DEPTH),
        .BYPASS(1'b0)
    ) u_src_fifo (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(i_req_valid[src]),
        .i_push_data (entry),
        .o_push_ready(o_req_ready[src]),
        .o_pop_valid (src_valid[src]),
        .o_pop_data  (src_head[src]),
        .i_pop_ready (src_pop[src]),
        .o_count     ()
    );
  end

  // ==========================================================================
  // Slice inputs
  // ==========================================================================

  logic [SLICES-1:0][      HOSTS-1:0] host_gnt;
  logic [SLICES-1:0]                  host_push;
  logic [SLICES-1:0][STASH_PORTS-1:0] stash_gnt;
  logic [SLICES-1:0]                  stash_push;

  for (genvar slc = 0; slc < SLICES; slc++) begin : g_slice_in
    logic     [      HOSTS-1:0] host_req;
    logic     [      HOSTS-1:0] host_iso;
    logic     [     HIDX_W-1:0] host_gnt_idx;
    hly_req_t                   host_sel;
    logic                       host_avail;
    logic                       host_data_avail;
    logic                       host_take;
    logic                       host_data_take;
    cmd_t                       host_cmd_in;
    cmd_t                       host_cmd;
    wdata_t                     host_wdata;
    logic     [STASH_PORTS-1:0] stash_req;
    logic     [STASH_PORTS-1:0] stash_iso;
    logic     [     SIDX_W-1:0] stash_gnt_idx;
    hly_req_t                   stash_sel;
    logic                       stash_avail;
    logic                       stash_data_avail;
    logic                       stash_data_push;
    logic                       stash_take;
    logic                       stash_data_take;
    cmd_t                       stash_cmd_in;
    cmd_t                       stash_cmd;
    wdata_t                     stash_wdata;

    // Host writes need data credit
    always_comb begin
      for (int unsigned host = 0; host < HOSTS; host++) begin
        host_req[host] = src_valid[host] && (src_head[host].slice == slice_t'(slc)) &&
            (host_data_avail || !carries_data(src_head[host].req.op));
        host_iso[host] = src_head[host].req.iso;
      end
    end

    hly_arb #(
        .N(HOSTS)
    ) u_host_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (host_req),
        .i_iso      (host_iso),
        .i_low      ('0),
        .i_age_limit(i_age_limit),
        .i_take     (host_push[slc]),
        .o_gnt      (host_gnt[slc]),
        .o_gnt_idx  (host_gnt_idx)
    );

    assign host_push[slc] = (|host_req) && host_avail;
    assign host_sel = src_head[host_gnt_idx].req;
    assign host_cmd_in = '{
            src: host_sel.src,
            tag: host_sel.tag,
            op: host_sel.op,
            la: host_sel.la,
            part: host_sel.part,
            nt: host_sel.nt,
            iso: host_sel.iso
        };
    assign host_take = o_host_valid[slc] && i_host_ready[slc];
    assign host_data_take = host_take && carries_data(host_cmd.op);

    hly_xbar_queue #(
        .CMD_T      (cmd_t),
        .WDATA_T    (wdata_t),
        .QUEUE_DEPTH(QUEUE_DEPTH),
        .WDATA_DEPTH(WDATA_DEPTH)
    ) u_host_queue (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push      (host_push[slc]),
        .i_push_data (host_push[slc] && carries_data(host_sel.op)),
        .i_cmd       (host_cmd_in),
        .i_wdata     ('{mask: host_sel.mask, data: host_sel.data}),
        .o_avail     (host_avail),
        .o_data_avail(host_data_avail),
        .o_valid     (o_host_valid[slc]),
        .o_cmd       (host_cmd),
        .o_wdata     (host_wdata),
        .i_pop       (host_take),
        .i_pop_data  (host_data_take)
    );

    assign o_host_req[slc] = req_of(host_cmd, host_wdata);

    // Stash class, both stash ports on one queue and its credits
    always_comb begin
      for (int unsigned port = 0; port < STASH_PORTS; port++) begin
        stash_req[port] = src_valid[SRC_STASH+port] &&
            (src_head[SRC_STASH+port].slice == slice_t'(slc)) &&
            (stash_data_avail || !carries_data(src_head[SRC_STASH+port].req.op));
        stash_iso[port] = src_head[SRC_STASH+port].req.iso;
      end
    end

    hly_arb #(
        .N(STASH_PORTS)
    ) u_stash_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (stash_req),
        .i_iso      (stash_iso),
        .i_low      ('0),
        .i_age_limit(i_age_limit),
        .i_take     (stash_push[slc]),
        .o_gnt      (stash_gnt[slc]),
        .o_gnt_idx  (stash_gnt_idx)
    );

    assign stash_push[slc] = (|stash_req) && stash_avail;
    assign stash_sel = src_head[SRC_STASH+stash_gnt_idx].req;
    assign stash_cmd_in = '{
            src: stash_sel.src,
            tag: stash_sel.tag,
            op: stash_sel.op,
            la: stash_sel.la,
            part: stash_sel.part,
            nt: stash_sel.nt,
            iso: stash_sel.iso
        };
    assign stash_data_push = stash_push[slc] && carries_data(stash_sel.op);
    assign stash_take = o_stash_valid[slc] && i_stash_ready[slc];
    assign stash_data_take = stash_take && carries_data(stash_cmd.op);

    hly_xbar_queue #(
        .CMD_T      (cmd_t),
        .WDATA_T    (wdata_t),
        .QUEUE_DEPTH(QUEUE_DEPTH),
        .WDATA_DEPTH(WDATA_DEPTH)
    ) u_stash_queue (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push      (stash_push[slc]),
        .i_push_data (stash_data_push),
        .i_cmd       (stash_cmd_in),
        .i_wdata     ('{mask: stash_sel.mask, data: stash_sel.data}),
        .o_avail     (stash_avail),
        .o_data_avail(stash_data_avail),
        .o_valid     (o_stash_valid[slc]),
        .o_cmd       (stash_cmd),
        .o_wdata     (stash_wdata),
        .i_pop       (stash_take),
        .i_pop_data  (stash_data_take)
    );

    assign o_stash_req[slc] = req_of(stash_cmd, stash_wdata);
  end

  // Source head leaves
  always_comb begin
    src_pop = '0;
    for (int unsigned slc = 0; slc < SLICES; slc++) begin
      for (int unsigned host = 0; host < HOSTS; host++) begin
        src_pop[host] |= host_gnt[slc][host] && host_push[slc];
      end
      for (int unsigned port = 0; port < STASH_PORTS; port++) begin
        src_pop[SRC_STASH+port] |= stash_gnt[slc][port] && stash_push[slc];
      end
    end
  end

  // ==========================================================================
  // Slice response queues
  // ==========================================================================

  logic     [ SLICES-1:0]             rsp_valid;
  hly_rsp_t [ SLICES-1:0]             rsp_head;
  logic     [ SLICES-1:0]             rsp_pop;
  logic     [SOURCES-1:0][SLICES-1:0] rsp_gnt;

  for (genvar slc = 0; slc < SLICES; slc++) begin : g_rsp_queue
    hly_fifo #(
        .T     (hly_rsp_t),
        .DEPTH (RSP_DEPTH),
        .BYPASS(1'b0)
    ) u_rsp_fifo (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(i_slc_rsp_valid[slc]),
        .i_push_data (i_slc_rsp[slc]),
        .o_push_ready(o_slc_rsp_ready[slc]),
        .o_pop_valid (rsp_valid[slc]),
        .o_pop_data  (rsp_head[slc]),
        .i_pop_ready (rsp_pop[slc]),
        .o_count     ()
    );
  end

  always_comb begin
    rsp_pop = '0;
    for (int unsigned src = 0; src < SOURCES; src++) begin
      rsp_pop |= rsp_gnt[src];
    end
  end

  // ==========================================================================
  // Source response outputs
  // ==========================================================================

  logic     [SOURCES-1:0] rsp_valid_r;
  logic     [SOURCES-1:0] rsp_valid_nxt;
  hly_rsp_t [SOURCES-1:0] rsp_r;
  hly_rsp_t [SOURCES-1:0] rsp_nxt;

  for (genvar src = 0; src < SOURCES; src++) begin : g_rsp_out
    logic [SLICES-1:0] req;
    logic [RIDX_W-1:0] gnt_idx;

    always_comb begin
      for (int unsigned slc = 0; slc < SLICES; slc++) begin
        req[slc] = rsp_valid[slc] && (rsp_head[slc].src == src_t'(src));
      end
    end

    hly_arb #(
        .N(SLICES)
    ) u_rsp_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (req),
        .i_iso      ('0),
        .i_low      ('0),
        .i_age_limit(i_age_limit),
        .i_take     (|req),
        .o_gnt      (rsp_gnt[src]),
        .o_gnt_idx  (gnt_idx)
    );

    assign rsp_valid_nxt[src] = |req;
    assign rsp_nxt[src]       = rsp_head[gnt_idx];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= '0;
    end else begin
      rsp_valid_r <= rsp_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned src = 0; src < SOURCES; src++) begin
      if (rsp_valid_nxt[src]) begin
        rsp_r[src] <= rsp_nxt[src];
      end
    end
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp       = rsp_r[HOSTS-1:0];

  for (genvar port = 0; port < STASH_PORTS; port++) begin : g_stash_rsp
    assign o_stash_rsp[port] = ack_of(rsp_r[SRC_STASH+port]);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (SLICES >= 1 && SLICES <= 8 && (SLICES & (SLICES - 1)) == 0)
    else $fatal(1, "hly_xbar: SLICES must be a power of two from 1 to 8");
    assert (SETS >= 64 && SETS <= 512 && (SETS & (SETS - 1)) == 0)
    else $fatal(1, "hly_xbar: SETS must be a power of two from 64 to 512");
  end

  for (genvar src = 0; src < SOURCES; src++) begin : g_src_check
    a_req_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[src] && !o_req_ready[src] ##1 $past(i_rst_n) |->
        i_req_valid[src] && $stable(i_req[src]));

    a_req_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid[src] |-> i_req[src].src == src_t'(src));

    a_rsp_one_hot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rsp_gnt[src]));
  end

  for (genvar slc = 0; slc < SLICES; slc++) begin : g_slice_check
    a_host_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_host_valid[slc] && !i_host_ready[slc] ##1 $past(i_rst_n) |->
        o_host_valid[slc] && $stable(o_host_req[slc]));

    a_stash_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_stash_valid[slc] && !i_stash_ready[slc] ##1 $past(i_rst_n) |->
        o_stash_valid[slc] && $stable(o_stash_req[slc]));

    a_slc_rsp_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_slc_rsp_valid[slc] && !o_slc_rsp_ready[slc] ##1 $past(i_rst_n) |->
        i_slc_rsp_valid[slc] && $stable(i_slc_rsp[slc]));

    a_rsp_source_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_slc_rsp_valid[slc] |-> int'(i_slc_rsp[slc].src) < SOURCES);

    a_host_class :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_host_valid[slc] |-> int'(o_host_req[slc].src) < HOSTS);

    a_stash_class :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stash_valid[slc] |-> is_stash_src(
        o_stash_req[slc].src
    ));
  end

  // Order per source and slice
  typedef struct packed {
    tag_t    tag;
    hly_op_e op;
    la_t     la;
  } order_key_t;

  order_key_t order_q[SOURCES][SLICES][$];

  function automatic order_key_t key_of(tag_t tag, hly_op_e op, la_t la);
    return '{tag: tag, op: op, la: la};
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int src = 0; src < SOURCES; src++) begin
        for (int slc = 0; slc < SLICES; slc++) begin
          order_q[src][slc].delete();
        end
      end
    end else begin
      for (int src = 0; src < SOURCES; src++) begin
        if (src_pop[src]) begin
          order_q[src][src_head[src].slice].push_back(
              key_of(src_head[src].req.tag, src_head[src].req.op, src_head[src].req.la));
        end
      end
      for (int slc = 0; slc < SLICES; slc++) begin
        if (o_host_valid[slc] && i_host_ready[slc]) begin
          a_host_order :
          assert (order_q[o_host_req[slc].src][slc].size() != 0 && order_q[o_host_req[slc].src][slc][0] == key_of(
              o_host_req[slc].tag, o_host_req[slc].op, o_host_req[slc].la
          ))
          else $error("hly_xbar: host request out of order at slice %0d", slc);
          if (order_q[o_host_req[slc].src][slc].size() != 0) begin
            void'(order_q[o_host_req[slc].src][slc].pop_front());
          end
        end
        if (o_stash_valid[slc] && i_stash_ready[slc]) begin
          a_stash_order :
          assert (order_q[o_stash_req[slc].src][slc].size() != 0 && order_q[o_stash_req[slc].src][slc][0] == key_of(
              o_stash_req[slc].tag, o_stash_req[slc].op, o_stash_req[slc].la
          ))
          else $error("hly_xbar: stash request out of order at slice %0d", slc);
          if (order_q[o_stash_req[slc].src][slc].size() != 0) begin
            void'(order_q[o_stash_req[slc].src][slc].pop_front());
          end
        end
      end
    end
  end
`endif

endmodule
