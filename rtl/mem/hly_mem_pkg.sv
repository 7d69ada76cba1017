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

  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_LINE = 3'd6;

  typedef logic [MEM_ID_W-1:0] mem_id_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [BLOCK_LINES-1:0] pos_vec_t;
  typedef logic [BLOCK_W-1:0] block_t;

  // AR or AW request
  typedef struct packed {
    mem_id_t    id;
    pa_t        addr;
    logic [7:0] len;
    logic [2:0] size;
  } hly_mem_addr_t;

  typedef struct packed {
    line_t data;
    mask_t strb;
    logic  last;
  } hly_mem_wbeat_t;

  // Uncached ID of a stream: the fill and write-back IDs sit below it
  function automatic mem_id_t unc_id(int unsigned stream);
    return mem_id_t'(MEM_FILL_IDS + stream);
  endfunction

  // Byte lanes of beat number beat of an INCR burst that starts at addr
  function automatic mask_t beat_lanes(logic [5:0] addr, logic [2:0] size, beat_t beat);
    logic  [6:0] start;
    logic  [6:0] lane;
    mask_t       lanes;
    start = ((7'(addr) >> size) << size) + 7'(7'(beat) << size);
    for (int unsigned byte_idx = 0; byte_idx < MASK_W; byte_idx++) begin
      lane = 7'(byte_idx);
      lanes[byte_idx] = ((lane >> size) == (start >> size));
    end
    return lanes;
  endfunction

  function automatic logic [1:0] first_pos(pos_vec_t lines);
    for (int pos = 0; pos < int'(BLOCK_LINES); pos++) begin
      if (lines[pos]) begin
        return 2'(pos);
      end
    end
    return '0;
  endfunction

  function automatic logic [1:0] last_pos(pos_vec_t lines);
    for (int pos = int'(BLOCK_LINES) - 1; pos >= 0; pos--) begin
      if (lines[pos]) begin
        return 2'(pos);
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
  function automatic logic [1:0] worst_resp(logic [1:0] resp_a, logic [1:0] resp_b);
    return (resp_a > resp_b) ? resp_a : resp_b;
  endfunction

endpackage
