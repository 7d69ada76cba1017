// ============================================================================
// hly_host_pkg.sv : host port private types and helpers
// ============================================================================

package hly_host_pkg;

  import hly_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned SLOT_W = $clog2(ROB_LINES);
  localparam int unsigned TXN_W = $clog2(HOST_TXNS);
  localparam int unsigned PAGE_OFF_W = 12;
  localparam int unsigned PAGE_W = PA_W - PAGE_OFF_W;
  localparam int unsigned LINE_IDX_W = PAGE_OFF_W - LINE_OFF_W;
  localparam int unsigned VISIT_W = 9;
  localparam int unsigned PIECE_BEATS_W = 7;
  localparam int unsigned PEND_W = 9;
  localparam int unsigned WIN_CNT_W = $clog2(HOST_TXNS + 1);
  localparam int unsigned LANE_W = $clog2(HOST_STRB_W);
  localparam int unsigned MAX_SIZE = $clog2(HOST_STRB_W);
  localparam int unsigned UNC_SEQ_W = 8;
  localparam int unsigned AX_WAIT_W = 2;
  localparam int unsigned AW_OPEN_W = TXN_W + 2;

  // Write bit of a tag
  localparam int unsigned TAG_WRITE = TAG_W - 1;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [TXN_W-1:0] txn_idx_t;
  typedef logic [PAGE_OFF_W-1:0] page_off_t;
  typedef logic [LINE_IDX_W-1:0] line_idx_t;
  typedef logic [HOST_ID_W-1:0] axi_id_t;
  typedef logic [UNC_SEQ_W-1:0] unc_seq_t;
  typedef logic [AX_WAIT_W-1:0] ax_wait_t;
  typedef logic [WINDOWS-1:0] win_mask_t;
  typedef logic [AW_OPEN_W-1:0] aw_open_t;

  // ==========================================================================
  // AXI encodings
  // ==========================================================================

  localparam axi_burst_t BURST_FIXED = 2'd0;
  localparam axi_burst_t BURST_INCR = 2'd1;
  localparam axi_burst_t BURST_WRAP = 2'd2;

  localparam axi_resp_t RESP_OKAY = 2'd0;
  localparam axi_resp_t RESP_SLVERR = 2'd2;
  localparam axi_resp_t RESP_DECERR = 2'd3;

  // ==========================================================================
  // Accepted transaction
  // ==========================================================================

  // Transaction decoded at acceptance
  typedef struct packed {
    axi_id_t                  id;
    pa_t                      addr;
    axi_len_t                 len;
    axi_size_t                size;
    axi_burst_t               burst;
    axi_resp_t                err;
    logic                     hit;
    win_idx_t                 win;
    logic                     uncached;
    logic                     bypass;
    logic                     consume;
    logic                     nt;
    part_t                    part;
    logic                     iso;
    logic [PAGE_W-1:0]        page;
    page_off_t                first_off;
    logic [VISIT_W-1:0]       visits;
    line_idx_t                line_mask;
    logic                     first_full;
    logic                     last_full;
    logic                     mid_full;
    logic [PIECE_BEATS_W-1:0] first_beats;
    logic [PIECE_BEATS_W-1:0] mid_beats;
    logic [PIECE_BEATS_W-1:0] last_beats;
    unc_seq_t                 unc_mark;     // write pieces ahead
    txn_idx_t                 rtxn;         // reorder entry of a read
  } hly_host_txn_t;

  // Address phase in the input register
  typedef struct packed {
    axi_id_t                id;
    pa_t                    addr;
    axi_len_t               len;
    axi_size_t              size;
    axi_burst_t             burst;
    logic [HOST_USER_W-1:0] user;
    unc_seq_t               mark;   // write pieces ahead
    logic                   late;   // taken while a commit was pending
    logic                   epoch;  // commit epoch at the handshake
  } hly_host_ax_t;

  // W beat in the input register
  typedef struct packed {
    logic [HOST_DATA_W-1:0] data;
    logic [HOST_STRB_W-1:0] strb;
    logic                   last;
  } hly_host_w_t;

  // Write attributes by index
  typedef struct packed {
    pa_t               addr;
    axi_len_t          len;
    axi_size_t         size;
    axi_burst_t        burst;
    axi_resp_t         err;
    logic              uncached;
    logic              bypass;
    logic              nt;
    part_t             part;
    logic              iso;
    logic [PAGE_W-1:0] page;
    page_off_t         first_off;
  } hly_host_wattr_t;

  // Read line toward R
  typedef struct packed {
    line_t     data;
    axi_resp_t resp;
    txn_idx_t  txn;
    logic      refused;
  } hly_host_line_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Next beat address in page
  function automatic page_off_t next_beat_addr(page_off_t addr, axi_size_t size, axi_burst_t burst, axi_len_t len);
    page_off_t bytes;
    page_off_t incr;
    page_off_t wrap;
    bytes = page_off_t'(1) << size;
    incr  = (addr & ~(bytes - page_off_t'(1))) + bytes;
    wrap  = (page_off_t'(len) + page_off_t'(1)) << size;
    wrap  = wrap - page_off_t'(1);
    case (burst)
      BURST_FIXED: return addr;
      BURST_WRAP:  return (addr & ~wrap) | (incr & wrap);
      default:     return incr;
    endcase
  endfunction

  // Byte lanes of a beat
  function automatic logic [HOST_STRB_W-1:0] beat_lanes(logic [LANE_W-1:0] addr, axi_size_t size);
    logic [LANE_W-1:0] last;
    logic [HOST_STRB_W-1:0] lanes;
    last = addr | LANE_W'((1 << size) - 1);
    for (int unsigned lane = 0; lane < HOST_STRB_W; lane++) begin
      lanes[lane] = (LANE_W'(lane) >= addr) && (LANE_W'(lane) <= last);
    end
    return lanes;
  endfunction

  // Worst response, DECERR first
  function automatic axi_resp_t worst_resp(axi_resp_t a, axi_resp_t b);
    if ((a == RESP_DECERR) || (b == RESP_DECERR)) begin
      return RESP_DECERR;
    end
    if ((a == RESP_SLVERR) || (b == RESP_SLVERR)) begin
      return RESP_SLVERR;
    end
    return RESP_OKAY;
  endfunction

  // Lowest request, else 0
  function automatic logic [TXN_W-1:0] first_req(logic [HOST_TXNS-1:0] req);
    logic [TXN_W-1:0] pick;
    pick = '0;
    for (int idx = HOST_TXNS - 1; idx >= 0; idx--) begin
      if (req[idx]) begin
        pick = TXN_W'(idx);
      end
    end
    return pick;
  endfunction

  // Round-robin pick from pointer
  // Both halves are searched side by side to keep a shifter and adder off the path.
  function automatic logic [TXN_W-1:0] rr_pick(logic [HOST_TXNS-1:0] req, logic [TXN_W-1:0] ptr);
    logic [HOST_TXNS-1:0] upper;
    upper = req & ({HOST_TXNS{1'b1}} << ptr);
    if (upper != '0) begin
      return first_req(upper);
    end
    if (req != '0) begin
      return first_req(req);
    end
    return ptr;
  endfunction

endpackage
