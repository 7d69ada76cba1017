// ============================================================================
// hly_ring_space.sv : free space and placement of the taken request
// ============================================================================

module hly_ring_space
  import hly_pkg::*;
  import hly_regs_pkg::*;
(
    // Ring of the request
    input  logic          [RING_SIZE_W-1:0] i_ring_size,
    input  logic                            i_capture,
    input  log2_segs_t                      i_log2_segs,
    input  ring_off_t                       i_seg_base,
    input  hly_ring_ptr_t                   i_ring_rsv,
    input  hly_ring_ptr_t                   i_ring_cons,
    input  burst_lines_t                    i_lines,
    output ring_off_t                       o_ring_off,
    output logic          [  PTR_OFF_W-1:0] o_ring_entries,
    output logic                            o_ring_fits,
    output burst_lines_t                    o_ring_short,
    output hly_ring_ptr_t                   o_ring_next,
    output hly_ring_ptr_t                   o_ring_cons_next,

    // Record ring of the port
    input  logic          [RING_SIZE_W-1:0] i_rec_size,
    input  hly_ring_ptr_t                   i_rec_cons,
    input  hly_ring_ptr_t                   i_rec_rsv,
    output logic                            o_rec_fits,
    output hly_ring_ptr_t                   o_rec_next
);

  typedef logic [PTR_OFF_W:0] wide_t;

  logic          [PTR_OFF_W-1:0] whole_entries;
  hly_ring_ptr_t                 whole_next;
  wide_t                         ring_fill;
  wide_t                         ring_free;
  logic                          ring_order_ok;
  logic          [PTR_OFF_W-1:0] seg_entries;
  hly_ring_ptr_t                 seg_next;
  wide_t                         seg_fill;
  wide_t                         seg_free;
  logic                          seg_fits;
  burst_lines_t                  seg_short;
  hly_ring_ptr_t                 seg_cons_next;
  logic                          seg_order_ok;
  logic          [PTR_OFF_W-1:0] rec_entries;
  wide_t                         rec_fill;
  wide_t                         rec_free;
  burst_lines_t                  rec_short;
  hly_ring_ptr_t                 rec_cons_next;
  logic                          rec_order_ok;

  // ==========================================================================
  // Ring
  // ==========================================================================

  hly_ring_ptr #(
      .OFF_W (PTR_OFF_W),
      .SIZE_W(RING_SIZE_W),
      .UNIT_W(LINES_MB_W),
      .N_W   (BURST_LINES_W)
  ) u_ring_space (
      .i_size     (i_ring_size),
      .i_shift    ('0),
      .i_cons     (i_ring_cons),
      .i_prod     (i_ring_rsv),
      .i_lines    (i_lines),
      .i_value    (i_ring_cons),
      .o_entries  (whole_entries),
      .o_fill     (ring_fill),
      .o_free     (ring_free),
      .o_fits     (o_ring_fits),
      .o_short    (o_ring_short),
      .o_next     (whole_next),
      .o_cons_next(o_ring_cons_next),
      .o_order_ok (ring_order_ok)
  );

  // ==========================================================================
  // Capture segment
  // ==========================================================================

  // The reserved pointer of a capture ring counts from its active segment's
  // first line. Free space is not read, because the segment is overwritten.
  hly_ring_ptr #(
      .OFF_W (PTR_OFF_W),
      .SIZE_W(RING_SIZE_W),
      .UNIT_W(LINES_MB_W),
      .N_W   (BURST_LINES_W)
  ) u_seg_space (
      .i_size     (i_ring_size),
      .i_shift    (i_log2_segs),
      .i_cons     (i_ring_rsv),
      .i_prod     (i_ring_rsv),
      .i_lines    (i_lines),
      .i_value    (i_ring_rsv),
      .o_entries  (seg_entries),
      .o_fill     (seg_fill),
      .o_free     (seg_free),
      .o_fits     (seg_fits),
      .o_short    (seg_short),
      .o_next     (seg_next),
      .o_cons_next(seg_cons_next),
      .o_order_ok (seg_order_ok)
  );

  // ==========================================================================
  // Placement
  // ==========================================================================

  assign o_ring_off     = i_capture ? i_seg_base + i_ring_rsv.off : i_ring_rsv.off;
  assign o_ring_entries = i_capture ? seg_entries : whole_entries;
  assign o_ring_next    = i_capture ? seg_next : whole_next;

  // ==========================================================================
  // Record ring
  // ==========================================================================

  hly_ring_ptr #(
      .OFF_W (PTR_OFF_W),
      .SIZE_W(RING_SIZE_W),
      .UNIT_W(LINES_MB_W),
      .N_W   (BURST_LINES_W)
  ) u_rec_space (
      .i_size     (i_rec_size),
      .i_shift    ('0),
      .i_cons     (i_rec_cons),
      .i_prod     (i_rec_rsv),
      .i_lines    (burst_lines_t'(1)),
      .i_value    (i_rec_cons),
      .o_entries  (rec_entries),
      .o_fill     (rec_fill),
      .o_free     (rec_free),
      .o_fits     (o_rec_fits),
      .o_short    (rec_short),
      .o_next     (o_rec_next),
      .o_cons_next(rec_cons_next),
      .o_order_ok (rec_order_ok)
  );

  logic unused_ptr;
  assign unused_ptr = ^{
    ring_fill, ring_free, ring_order_ok, seg_fill, seg_free, seg_fits, seg_short, seg_cons_next,
    seg_order_ok, rec_entries, rec_fill, rec_free, rec_short,
    rec_cons_next, rec_order_ok
  };

endmodule
