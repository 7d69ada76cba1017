// ============================================================================
// hly_regs_check.sv : APB write checks of the first access cycle
// ============================================================================

module hly_regs_check
  import hly_pkg::*;
  import hly_regs_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_check,
    input  reg_sel_t                         i_sel,
    input  logic           [ APB_DATA_W-1:0] i_wdata,
    input  reg_word_t                        i_byte_mask,
    input  hly_win_table_t                   i_shadow,
    input  hly_bw_cfg_t    [      PARTS-1:0] i_bw,
    input  hly_ring_cfg_t  [      RINGS-1:0] i_ring,
    input  hly_cap_cfg_t   [      RINGS-1:0] i_cap,
    input  logic           [      RINGS-1:0] i_ring_inflight,
    input  logic           [STASH_PORTS-1:0] i_rec_en,
    input  part_t          [STASH_PORTS-1:0] i_rec_part,
    input  ring_size_t     [STASH_PORTS-1:0] i_rec_size,
    input  hly_ring_ptr_t  [STASH_PORTS-1:0] i_rec_cons,
    input  hly_ring_ptr_t  [      RINGS-1:0] i_ring_prod,
    input  hly_ring_ptr_t  [STASH_PORTS-1:0] i_rec_prod,
    output logic                             o_read_only,
    output logic                             o_refused,
    output logic                             o_pend_check,
    output logic                             o_maint_check,
    output logic                             o_ring_cons_check,
    output logic                             o_rec_cons_check,
    output logic           [      RINGS-1:0] o_ring_fits,
    output logic           [STASH_PORTS-1:0] o_rec_fits
);

  // Current values
  unit_idx_t                        unit;
  logic                             port;
  reg_word_t                        ring_ctrl;
  reg_word_t                        rec_ctrl;
  reg_word_t                        win_ctrl;

  // Merged write values
  reg_layout_t                      written;
  reg_layout_t                      win_value;
  reg_layout_t                      bw_word_value;
  hly_bw_cfg_t                      bw_value;
  logic                             unused_bw_bits;
  reg_layout_t                      ring_word;
  reg_layout_t                      rec_word;
  hly_ring_ptr_t  [      RINGS-1:0] ring_value;
  hly_ring_ptr_t  [STASH_PORTS-1:0] rec_value;
  reg_layout_t                      cap_ctrl_value;
  reg_layout_t    [      RINGS-1:0] cap_post_value;

  // Consumer order
  hly_cons_span_t [      RINGS-1:0] ring_span;
  hly_cons_span_t [STASH_PORTS-1:0] rec_span;

  // Field checks
  logic                             ring_clears_en;
  logic                             ring_port_held;
  logic                             rec_clears_en;
  logic                             mode_three_write;
  logic                             capture_enable;
  logic           [      RINGS-1:0] post_fits;
  logic           [      RINGS-1:0] post_value_fits;

  // ==========================================================================
  // Merged values
  // ==========================================================================

  assign unit      = i_sel.unit[UNIT_IDX_W-1:0];
  assign port      = i_sel.unit[0];
  assign ring_ctrl = ring_ctrl_word(i_ring[unit], 1'b0);
  assign rec_ctrl  = rec_ctrl_word(i_rec_en[port], i_rec_part[port]);
  assign win_ctrl  = win_word(i_shadow[i_sel.unit], WIN_CTRL);

  // Every ring is compared at once and the ring is picked afterwards, so the
  // address decode runs beside the comparators instead of in front of them
  always_comb begin
    for (int unsigned r = 0; r < RINGS; r++) begin
      hly_cons_span_t [1:0] spans;
      ring_value[r] = merge_ptr(i_ring[r].cons, i_wdata, i_byte_mask);
      spans = cons_spans(i_ring[r].cons, i_ring_prod[r], i_ring[r].size);
      ring_span[r] = spans[ring_value[r].wrap!=i_ring[r].cons.wrap];
      o_ring_fits[r] = cons_in_span(ring_span[r], ring_value[r].off, i_ring[r].size);
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < STASH_PORTS; p++) begin
      hly_cons_span_t [1:0] spans;
      rec_value[p] = merge_ptr(i_rec_cons[p], i_wdata, i_byte_mask);
      spans = cons_spans(i_rec_cons[p], i_rec_prod[p], i_rec_size[p]);
      rec_span[p] = spans[rec_value[p].wrap!=i_rec_cons[p].wrap];
      o_rec_fits[p] = cons_in_span(rec_span[p], rec_value[p].off, i_rec_size[p]);
    end
  end

  // CAP_POST against the segment of the held RING_SIZE and LOG2_SEGS, as
  // held for a capture enable and as written for a CAP_POST write
  always_comb begin
    for (int unsigned r = 0; r < RINGS; r++) begin
      post_fits[r] = cap_post_fits(i_cap[r].post, i_ring[r].size, i_cap[r].log2_segs);
      cap_post_value[r] =
          merge(reg_cap_post_t'{lines: i_cap[r].post, default: '0}, i_wdata, i_byte_mask);
      post_value_fits[r] =
          cap_post_fits(cap_post_value[r].cap_post.lines, i_ring[r].size, i_cap[r].log2_segs);
    end
  end

  assign cap_ctrl_value = merge(
      reg_cap_ctrl_t'{log2_segs: i_cap[unit].log2_segs, default: '0}, i_wdata, i_byte_mask
  );

  assign written = i_wdata & i_byte_mask;
  assign win_value = merge(win_ctrl, i_wdata, i_byte_mask);
  assign mode_three_write = (win_value.win_ctrl.mode == MODE_RSVD);
  assign bw_word_value = merge(bw_word(i_bw[unit]), i_wdata, i_byte_mask);
  assign bw_value = bw_from_word(bw_word_value.bw_ctrl);
  assign unused_bw_bits = ^{bw_word_value.bw_ctrl.rsvd_high, bw_word_value.bw_ctrl.rsvd_low};

  // Only a write that clears EN alone, fields compared, reaches an enabled ring
  assign ring_word = merge(ring_ctrl, i_wdata, i_byte_mask);
  assign rec_word = merge(rec_ctrl, i_wdata, i_byte_mask);
  assign ring_clears_en = !ring_word.ring_ctrl.en
      && (ring_word.ring_ctrl.policy == i_ring[unit].policy)
      && (ring_word.ring_ctrl.port == i_ring[unit].port)
      && (ring_word.ring_ctrl.channel_map == i_ring[unit].channel_map);
  assign rec_clears_en = !rec_word.rec_ctrl.en && (rec_word.rec_ctrl.part == i_rec_part[port]);
  assign capture_enable = ring_word.ring_ctrl.en && (ring_word.ring_ctrl.policy == POLICY_CAPTURE);

  // A ring keeps its port while it has granted bursts that have not retired,
  // also when it is disabled
  assign ring_port_held = (ring_word.ring_ctrl.port != i_ring[unit].port) && i_ring_inflight[unit];

  // ==========================================================================
  // Checks by register
  // ==========================================================================

  always_comb begin
    o_read_only       = 1'b0;
    o_refused         = 1'b0;
    o_ring_cons_check = 1'b0;
    o_rec_cons_check  = 1'b0;
    o_pend_check      = 1'b0;
    o_maint_check     = 1'b0;
    case (i_sel.kind)
      K_ID, K_CONFIG, K_STATUS, K_ERR_INFO, K_ERR_ADDR_LO, K_ERR_ADDR_HI, K_WIN_ACTIVE,
      K_PART_COUNT, K_CH_CLASS, K_MEM_LINES: begin
        o_read_only = 1'b1;
      end
      K_COMMIT: o_pend_check = 1'b1;
      K_BW_CTRL: o_refused = bw_refused(bw_value);
      K_WIN_SHADOW: begin
        o_pend_check = 1'b1;
        o_refused    = (i_sel.word[1:0] == WIN_CTRL) && mode_three_write;
      end
      K_RING: begin
        case (i_sel.word[2:0])
          RING_PROD, RING_LOSS_LO, RING_LOSS_HI: o_read_only = 1'b1;
          RING_CONS: o_ring_cons_check = 1'b1;
          RING_WMARK: o_refused = 1'b0;
          RING_CTRL: begin
            o_refused = (i_ring[unit].en && !ring_clears_en) || ring_port_held
                || (capture_enable && !post_fits[unit]);
          end
          default: o_refused = i_ring[unit].en;
        endcase
      end
      K_CAP: begin
        case (i_sel.word[2:0])
          CAP_CTRL_WORD: begin
            o_refused = i_ring[unit].en || !cap_log2_segs_valid(cap_ctrl_value.cap_ctrl.log2_segs);
          end
          CAP_POST_WORD:                   o_refused = i_ring[unit].en || !post_value_fits[unit];
          CAP_TRIGGER_WORD, CAP_FREE_WORD: o_refused = 1'b0;
          default:                         o_read_only = 1'b1;
        endcase
      end
      K_REC: begin
        case (i_sel.word[2:0])
          REC_PROD:  o_read_only = 1'b1;
          REC_CONS:  o_rec_cons_check = 1'b1;
          REC_WMARK: o_refused = 1'b0;
          REC_CTRL:  o_refused = i_rec_en[port] && !rec_clears_en;
          default:   o_refused = i_rec_en[port];
        endcase
      end
      K_CHAN: o_read_only = (i_sel.word[1:0] == CH_EXPECT);
      K_MAINT: begin
        case (i_sel.word[2:0])
          MAINT_STATUS, MAINT_KEPT: o_read_only = 1'b1;
          // START reads as zero, so only the written bit counts
          MAINT_CMD: o_maint_check = written.maint_cmd.start;
          default: o_refused = 1'b0;
        endcase
      end
      default: o_refused = 1'b0;
    endcase
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Span check against the direct check
  logic [      RINGS-1:0] ring_in_order;
  logic [STASH_PORTS-1:0] rec_in_order;

  always_comb begin
    for (int unsigned r = 0; r < RINGS; r++) begin
      ring_in_order[r] = cons_in_order(i_ring[r].cons, i_ring_prod[r], ring_value[r], i_ring[r].size);
    end
    for (int unsigned p = 0; p < STASH_PORTS; p++) begin
      rec_in_order[p] = cons_in_order(i_rec_cons[p], i_rec_prod[p], rec_value[p], i_rec_size[p]);
    end
  end

  a_cons_span_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_check |-> (o_ring_fits == ring_in_order) && (o_rec_fits == rec_in_order));

  a_refusal_has_one_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_check |-> $onehot0(
      {o_read_only, o_refused, o_ring_cons_check, o_rec_cons_check, o_maint_check}
  ));
`endif

endmodule
