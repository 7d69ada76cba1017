// ============================================================================
// hly_ring_mgr.sv : ring manager of the stash ports
// ============================================================================

module hly_ring_mgr
  import hly_pkg::*;
  import hly_regs_pkg::*;
  import hly_ring_pkg::*;
#(
    parameter int unsigned INFLIGHT = STASH_SLOTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Ring settings and pointers
    input  hly_ring_cfg_t [RINGS-1:0]              i_ring,
    output hly_ring_ptr_t [RINGS-1:0]              o_ring_prod,
    output logic          [RINGS-1:0]              o_ring_cons_set,
    output hly_ring_ptr_t [RINGS-1:0]              o_ring_cons,
    output logic          [RINGS-1:0]              o_ring_inflight,
    input  logic                                   i_snapshot,
    output logic          [RINGS-1:0][COUNT_W-1:0] o_ring_loss,

    // Record rings, one per stash port
    input  hly_rec_ring_t [STASH_PORTS-1:0] i_rec,
    output hly_ring_ptr_t [STASH_PORTS-1:0] o_rec_prod,

    // Window table and commit
    input  hly_win_table_t               i_win_active,
    input  hly_shadow_t                  i_win_shadow,
    input  logic           [WINDOWS-1:0] i_win_changed,
    input  logic                         i_commit_pending,
    output logic           [WINDOWS-1:0] o_win_busy,

    // Space decisions
    input  logic           [STASH_PORTS-1:0] i_space_valid,
    input  hly_space_req_t [STASH_PORTS-1:0] i_space,
    output logic           [STASH_PORTS-1:0] o_space_ready,
    output hly_space_gnt_t [STASH_PORTS-1:0] o_space_gnt,

    // Burst retirements
    input logic        [STASH_PORTS-1:0] i_retire_valid,
    input hly_retire_t [STASH_PORTS-1:0] i_retire,

    // Trigger capture
    input  hly_cap_cfg_t    [RINGS-1:0] i_cap,
    input  logic            [RINGS-1:0] i_cap_trigger,
    input  seg_mask_t       [RINGS-1:0] i_cap_free,
    output hly_cap_status_t [RINGS-1:0] o_cap_status,
    output logic            [RINGS-1:0] o_cap_lock,

    // Error report
    output logic     o_err_valid,
    output hly_err_t o_err
);

  hly_ring_ptr_t [      RINGS-1:0] ring_rsv;
  logic          [      RINGS-1:0] ring_epoch;
  logic          [      RINGS-1:0] ring_rise;
  hly_ring_ptr_t [STASH_PORTS-1:0] rec_rsv;
  logic          [STASH_PORTS-1:0] rec_rise;
  logic          [STASH_PORTS-1:0] en_stable;
  logic          [STASH_PORTS-1:0] port_grant;
  port_t                           dec_port;
  hly_ring_dec_t                   dec;
  logic                            trig_burst;
  logic                            end_burst;
  logic          [STASH_PORTS-1:0] retire_moved;
  hly_ring_seg_t [      RINGS-1:0] seg;

  // ==========================================================================
  // Enable edges
  // ==========================================================================

  hly_ring_edge u_edge (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ring     (i_ring),
      .i_rec      (i_rec),
      .o_ring_rise(ring_rise),
      .o_rec_rise (rec_rise),
      .o_en_stable(en_stable)
  );

  // ==========================================================================
  // Decision stage
  // ==========================================================================

  hly_ring_decide u_decide (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ring          (i_ring),
      .i_rec           (i_rec),
      .i_en_stable     (en_stable),
      .i_rec_rise      (rec_rise),
      .i_cap           (i_cap),
      .i_cap_trigger   (i_cap_trigger),
      .i_seg           (seg),
      .i_ring_rsv      (ring_rsv),
      .i_ring_epoch    (ring_epoch),
      .i_rec_rsv       (rec_rsv),
      .i_win_active    (i_win_active),
      .i_win_shadow    (i_win_shadow),
      .i_win_changed   (i_win_changed),
      .i_commit_pending(i_commit_pending),
      .i_space_valid   (i_space_valid),
      .i_space         (i_space),
      .o_space_ready   (o_space_ready),
      .o_space_gnt     (o_space_gnt),
      .o_port_grant    (port_grant),
      .o_dec_port      (dec_port),
      .o_dec           (dec),
      .o_trig_burst    (trig_burst),
      .o_end_burst     (end_burst),
      .o_ring_cons_set (o_ring_cons_set),
      .o_ring_cons     (o_ring_cons),
      .o_err_valid     (o_err_valid),
      .o_err           (o_err)
  );

  // ==========================================================================
  // Pointers, retirements and losses
  // ==========================================================================

  hly_ring_retire #(
      .INFLIGHT(INFLIGHT)
  ) u_retire (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ring         (i_ring),
      .i_rec          (i_rec),
      .i_ring_rise    (ring_rise),
      .i_rec_rise     (rec_rise),
      .i_cap          (i_cap),
      .i_port_grant   (port_grant),
      .i_dec_port     (dec_port),
      .i_dec          (dec),
      .i_end_burst    (end_burst),
      .i_retire_valid (i_retire_valid),
      .i_retire       (i_retire),
      .o_retire_moved (retire_moved),
      .o_ring_rsv     (ring_rsv),
      .o_ring_epoch   (ring_epoch),
      .o_rec_rsv      (rec_rsv),
      .o_ring_prod    (o_ring_prod),
      .o_ring_inflight(o_ring_inflight),
      .o_rec_prod     (o_rec_prod),
      .o_win_busy     (o_win_busy),
      .i_snapshot     (i_snapshot),
      .o_ring_loss    (o_ring_loss)
  );

  // ==========================================================================
  // Capture segments
  // ==========================================================================

  hly_ring_seg u_seg (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ring        (i_ring),
      .i_cap         (i_cap),
      .i_ring_rise   (ring_rise),
      .i_cap_trigger (i_cap_trigger),
      .i_cap_free    (i_cap_free),
      .o_cap_status  (o_cap_status),
      .o_cap_lock    (o_cap_lock),
      .i_port_grant  (port_grant),
      .i_dec         (dec),
      .i_trig_burst  (trig_burst),
      .i_end_burst   (end_burst),
      .i_retire_moved(retire_moved),
      .i_retire      (i_retire),
      .o_seg         (seg)
  );

endmodule
