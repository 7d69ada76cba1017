// ============================================================================
// hly_mem_pkg.sv : memory port private types and helpers
// ============================================================================

package hly_mem_pkg;
  import hly_pkg::*;

  localparam int unsigned FILL_ID_W = $clog2(MEM_FILL_IDS);
  localparam int unsigned WR_ID_W = $clog2(MEM_WR_IDS);
  localparam int unsigned INFLIGHT_W = $clog2(MEM_FILL_IDS + 1);
  localparam int unsigned BEAT_W = 6;
  localparam int unsigned BLOCK_W = LA_W - 2;
  localparam int unsigned BLOCK_LINES = 4;
  localparam int unsigned POS_W = $clog2(BLOCK_LINES);
  localparam int unsigned LANE_SUM_W = LINE_OFF_W + 1;

  localparam axi_burst_t BURST_INCR = 2'b01;
  localparam axi_size_t SIZE_LINE = 3'd6;

  typedef logic [MEM_ID_W-1:0] mem_id_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [BLOCK_LINES-1:0] pos_vec_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [PARTS-1:0] part_vec_t;

  // AR or AW request
  typedef struct packed {
    mem_id_t   id;
    pa_t       addr;
    axi_len_t  len;
    axi_size_t size;
    part_vec_t charge;
  } hly_mem_addr_t;

  typedef struct packed {
    line_t     data;
    mask_t     strb;
    logic      last;
    part_vec_t charge;
  } hly_mem_wbeat_t;

  function automatic part_vec_t part_bit(part_t part);
    return part_vec_t'(1) << part;
  endfunction

  // Uncached ID above the rest
  function automatic mem_id_t unc_id(int unsigned stream);
    return mem_id_t'(MEM_FILL_IDS + stream);
  endfunction

  // Byte lanes of INCR beat
  function automatic mask_t beat_lanes(logic [LINE_OFF_W-1:0] addr, axi_size_t size, beat_t beat);
    logic  [LANE_SUM_W-1:0] start;
    logic  [LANE_SUM_W-1:0] lane;
    mask_t                  lanes;
    start = ((LANE_SUM_W'(addr) >> size) << size) + LANE_SUM_W'(LANE_SUM_W'(beat) << size);
    for (int unsigned byte_idx = 0; byte_idx < MASK_W; byte_idx++) begin
      lane = LANE_SUM_W'(byte_idx);
      lanes[byte_idx] = ((lane >> size) == (start >> size));
    end
    return lanes;
  endfunction

  function automatic pos_t first_pos(pos_vec_t lines);
    for (int pos = 0; pos < int'(BLOCK_LINES); pos++) begin
      if (lines[pos]) begin
        return POS_W'(pos);
      end
    end
    return '0;
  endfunction

  function automatic pos_t last_pos(pos_vec_t lines);
    for (int pos = int'(BLOCK_LINES) - 1; pos >= 0; pos--) begin
      if (lines[pos]) begin
        return POS_W'(pos);
      end
    end
    return '0;
  endfunction

  // Lowest run of set positions
  function automatic pos_vec_t first_run(pos_vec_t lines);
    pos_vec_t run;
    logic     started;
    logic     ended;
    run     = '0;
    started = 1'b0;
    ended   = 1'b0;
    for (int pos = 0; pos < int'(BLOCK_LINES); pos++) begin
      if (lines[pos] && !ended) begin
        run[pos] = 1'b1;
        started  = 1'b1;
      end else if (started) begin
        ended = 1'b1;
      end
    end
    return run;
  endfunction

  // DECERR above SLVERR above OKAY
  function automatic axi_resp_t worst_resp(axi_resp_t resp_a, axi_resp_t resp_b);
    return (resp_a > resp_b) ? resp_a : resp_b;
  endfunction

endpackage
