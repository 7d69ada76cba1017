// ============================================================================
// hly_ring_pkg.sv : ring manager route and decision types
// ============================================================================

package hly_ring_pkg;

  import hly_pkg::*;
  import hly_regs_pkg::*;

  localparam int unsigned PORT_W = (STASH_PORTS > 1) ? $clog2(STASH_PORTS) : 1;

  typedef logic [PORT_W-1:0] port_t;

  // Channel route
  typedef struct packed {
    logic                   found;
    ring_t                  ring;
    hly_policy_e            policy;
    logic                   span_ok;
    mb_t                    first;
    mb_t                    last;
    logic [RING_SIZE_W-1:0] size;
    log2_segs_t             log2_segs;
  } hly_ring_route_t;

  // Registered decision
  typedef struct packed {
    hly_space_gnt_t gnt;
    logic           stored;
    logic           cons_check;
    logic           overwrite;
    logic           lost;
    burst_lines_t   lost_lines;
    hly_ring_ptr_t  cons_used;
    hly_ring_ptr_t  cons_next;
    hly_ring_ptr_t  prod_next;
    hly_ring_ptr_t  rec_next;
    logic           nowin;
    mb_t            err_mb;
    ring_off_t      err_off;
    burst_lines_t   lines;
    logic           cap;
    logic           cap_armed;
    logic           cap_post;
    logic           cap_reach;
  } hly_ring_dec_t;

  // Capture state of one ring read by the decision stage
  typedef struct packed {
    hly_cap_state_e state;
    seg_t           active;
    ring_off_t      active_base;
    ring_off_t      need;
  } hly_ring_seg_t;

  // Ring offset of the first line of segment seg. LOG2_SEGS lies from 1 to 4,
  // so a base is a multiple of 1,024 lines.
  function automatic ring_off_t seg_base_of(seg_t seg, logic [RING_SIZE_W-1:0] size,
                                            log2_segs_t log2_segs);
    logic [SEG_W+RING_SIZE_W-1:0] product;
    product = (SEG_W + RING_SIZE_W)'(seg) * (SEG_W + RING_SIZE_W)'(size);
    case (log2_segs)
      log2_segs_t'(2): return ring_off_t'({product, {(LINES_MB_W - 2) {1'b0}}});
      log2_segs_t'(3): return ring_off_t'({product, {(LINES_MB_W - 3) {1'b0}}});
      log2_segs_t'(4): return ring_off_t'({product, {(LINES_MB_W - 4) {1'b0}}});
      default:         return ring_off_t'({product, {(LINES_MB_W - 1) {1'b0}}});
    endcase
  endfunction

endpackage
