// ============================================================================
// hly_regs_cap.sv : trigger capture registers and pulses
// ============================================================================

module hly_regs_cap
  import hly_pkg::*;
  import hly_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register access: first access cycle of a write, accepted write
    input  logic      i_check,
    input  logic      i_write,
    input  reg_sel_t  i_sel,
    input  reg_word_t i_value,
    input  reg_word_t i_written,
    output reg_word_t o_rdata,
    output logic      o_trigger_refused,

    // Ring settings
    input hly_ring_cfg_t [RINGS-1:0] i_ring,

    // Ring manager
    output hly_cap_cfg_t    [RINGS-1:0] o_cap,
    output logic            [RINGS-1:0] o_cap_trigger,
    output seg_mask_t       [RINGS-1:0] o_cap_free,
    input  hly_cap_status_t [RINGS-1:0] i_cap_status,
    input  logic            [RINGS-1:0] i_cap_lock,

    // Missed-trigger counters
    output logic [RINGS-1:0]                   o_cap_miss,
    input  logic [RINGS-1:0][CAP_MISSED_W-1:0] i_cap_missed,

    // Causes
    output logic o_cause_miss,
    output logic o_cause_lock
);

  hly_cap_cfg_t [RINGS-1:0] cap_r;
  hly_cap_cfg_t [RINGS-1:0] cap_nxt;
  logic         [RINGS-1:0] trigger_r;
  logic         [RINGS-1:0] trigger_nxt;
  logic         [RINGS-1:0] miss_r;
  logic         [RINGS-1:0] miss_nxt;
  seg_mask_t    [RINGS-1:0] free_r;
  seg_mask_t    [RINGS-1:0] free_nxt;

  reg_layout_t              value;
  reg_layout_t              written;
  unit_idx_t                unit;
  logic                     cap_access;
  logic                     trigger;
  seg_mask_t    [RINGS-1:0] free_segs;
  logic         [RINGS-1:0] ready;

  assign value      = i_value;
  assign written    = i_written;
  assign unit       = i_sel.unit[UNIT_IDX_W-1:0];
  assign cap_access = (i_sel.kind == K_CAP);

  // ==========================================================================
  // Trigger acceptance
  // ==========================================================================

  // An idle ring has no reserved or closing segment, so a free segment is
  // one of the ring's segments that is neither locked nor active
  always_comb begin
    for (int unsigned r = 0; r < RINGS; r++) begin
      free_segs[r] = cap_segs(cap_r[r].log2_segs) & ~i_cap_status[r].locked
          & ~(seg_mask_t'(1) << i_cap_status[r].active);
      ready[r] = i_ring[r].en && (i_ring[r].policy == POLICY_CAPTURE)
          && (i_cap_status[r].state == CAP_IDLE) && (free_segs[r] != '0);
    end
  end

  // A write without bit 0 under its strobe is no trigger and is accepted
  assign trigger = cap_access && (i_sel.word[2:0] == CAP_TRIGGER_WORD) && written.cap_trigger.go;
  assign o_trigger_refused = trigger && !ready[unit];

  // ==========================================================================
  // Read words
  // ==========================================================================

  always_comb begin
    case (i_sel.word[2:0])
      CAP_CTRL_WORD:   o_rdata = reg_cap_ctrl_t'{log2_segs: cap_r[unit].log2_segs, default: '0};
      CAP_POST_WORD:   o_rdata = reg_cap_post_t'{lines: cap_r[unit].post, default: '0};
      CAP_STATUS_WORD: o_rdata = cap_status_word(i_cap_status[unit]);
      CAP_MISSED_WORD: o_rdata = reg_cap_missed_t'{count: i_cap_missed[unit]};
      default:         o_rdata = '0;
    endcase
  end

  // ==========================================================================
  // Settings and pulses
  // ==========================================================================

  always_comb begin
    cap_nxt     = cap_r;
    trigger_nxt = '0;
    miss_nxt    = '0;
    free_nxt    = '0;

    if (i_write && cap_access) begin
      case (i_sel.word[2:0])
        CAP_CTRL_WORD:    cap_nxt[unit].log2_segs = value.cap_ctrl.log2_segs;
        CAP_POST_WORD:    cap_nxt[unit].post = value.cap_post.lines;
        CAP_TRIGGER_WORD: trigger_nxt[unit] = trigger;
        CAP_FREE_WORD:    free_nxt[unit] = written.cap_free.segs;
        default:          cap_nxt[unit] = cap_r[unit];
      endcase
    end

    if (i_check && o_trigger_refused) begin
      miss_nxt[unit] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_r     <= {RINGS{CAP_CFG_RESET}};
      trigger_r <= '0;
      miss_r    <= '0;
      free_r    <= '0;
    end else begin
      cap_r     <= cap_nxt;
      trigger_r <= trigger_nxt;
      miss_r    <= miss_nxt;
      free_r    <= free_nxt;
    end
  end

  assign o_cap         = cap_r;
  assign o_cap_trigger = trigger_r;
  assign o_cap_free    = free_r;
  assign o_cap_miss    = miss_r;
  assign o_cause_miss  = (miss_r != '0);
  assign o_cause_lock  = (i_cap_lock != '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [RINGS-1:0] ring_en;
  logic [RINGS-1:0] segs_valid;
  logic [RINGS-1:0] post_bad;
  logic [RINGS-1:0] status_bad;

  always_comb begin
    for (int unsigned r = 0; r < RINGS; r++) begin
      ring_en[r]    = i_ring[r].en;
      segs_valid[r] = cap_log2_segs_valid(cap_r[r].log2_segs);
      post_bad[r]   = i_ring[r].en && (i_ring[r].policy == POLICY_CAPTURE)
          && !cap_post_fits(cap_r[r].post, i_ring[r].size, cap_r[r].log2_segs);
      status_bad[r] = ((i_cap_status[r].reserved != '0)
                       && !(i_cap_status[r].state inside {CAP_ARMED, CAP_POST}))
          || ((i_cap_status[r].closing != '0) && (i_cap_status[r].state != CAP_CLOSING));
    end
  end

  // Pulses
  a_trigger_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) |-> (trigger_r & ~$past(ready)) == '0);

  a_trigger_from_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && (trigger_r != '0) |-> $past(i_write && trigger));

  a_miss_when_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) |-> (miss_r & $past(ready)) == '0);

  a_trigger_or_miss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0(trigger_r | miss_r) && ((trigger_r & miss_r) == '0));

  a_free_from_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && (free_r != '0)
      |-> $past(i_write && cap_access && (i_sel.word[2:0] == CAP_FREE_WORD)));

  // Settings
  for (genvar r = 0; r < RINGS; r++) begin : g_ring
    a_settings_while_disabled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $past(i_rst_n) && $past(ring_en[r]) |-> $stable(cap_r[r]));
  end

  a_log2_segs_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) segs_valid == '1);

  a_enabled_post_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) post_bad == '0);

  // Ring manager status
  a_status_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) status_bad == '0);
`endif

endmodule
