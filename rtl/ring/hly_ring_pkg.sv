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
  } hly_ring_dec_t;

endpackage
