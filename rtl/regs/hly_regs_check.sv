// ============================================================================
// hly_regs_check.sv : APB write checks made in the setup phase
// ============================================================================

module hly_regs_check
  import hly_pkg::*;
  import hly_regs_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_setup,
    input  reg_sel_t                          i_sel,
    input  logic           [  APB_DATA_W-1:0] i_apb_pwdata,
    input  logic           [APB_DATA_W/8-1:0] i_apb_pstrb,
    input  reg_word_t                         i_byte_mask,
    input  hly_win_table_t                    i_shadow,
    input  hly_ring_cfg_t  [       RINGS-1:0] i_ring,
    input  logic                              i_rec_en,
    input  part_t                             i_rec_part,
    input  logic           [ RING_SIZE_W-1:0] i_rec_size,
    input  hly_ring_ptr_t                     i_rec_cons,
    input  logic           [       RINGS-1:0] i_ring_cons_set,
    input  hly_ring_ptr_t  [       RINGS-1:0] i_ring_cons,
    input  hly_ring_ptr_t  [       RINGS-1:0] i_ring_prod,
    input  hly_ring_ptr_t                     i_rec_prod,
    output logic                              o_read_only,
    output logic                              o_refused,
    output logic                              o_pend_check,
    output logic                              o_maint_check,
    output logic                              o_ring_cons_check,
    output logic                              o_rec_cons_check,
    output logic           [       RINGS-1:0] o_ring_fits,
    output logic                              o_rec_fits
);

  localparam reg_word_t WIN_MODE_BITS = reg_word_t'(12);
  localparam reg_word_t RING_CTRL_FIELDS = ring_ctrl_word(1'b1, '1, '1);
  localparam reg_word_t REC_CTRL_FIELDS = rec_ctrl_word(1'b1, '1);

  // Current values under the setup address
  unit_idx_t                  setup_unit;
  reg_word_t                  setup_ring_ctrl;
  reg_word_t                  setup_rec_ctrl;
  reg_word_t                  setup_win_ctrl;

  // Merged write values
  reg_word_t                  setup_win_value;
  reg_word_t                  setup_ring_word;
  reg_word_t                  setup_rec_word;
  hly_ring_ptr_t  [RINGS-1:0] setup_ring_cons;
  hly_ring_ptr_t  [RINGS-1:0] setup_ring_value;
  hly_ring_ptr_t              setup_rec_value;

  // Consumer order
  hly_cons_span_t [RINGS-1:0] setup_ring_span;
  logic           [RINGS-1:0] setup_ring_fits;
  hly_cons_span_t             setup_rec_span;
  logic                       rec_cons_ok;

  // Field checks
  logic                       ring_clears_en;
  logic                       rec_clears_en;
  logic                       mode_three_write;

  // Registered results
  logic                       read_only_r;
  logic                       read_only_nxt;
  logic                       refused_r;
  logic                       refused_nxt;
  logic                       ring_cons_check_r;
  logic                       ring_cons_check_nxt;
  logic                       rec_cons_check_r;
  logic                       rec_cons_check_nxt;
  logic                       pend_check_r;
  logic                       pend_check_nxt;
  logic                       maint_check_r;
  logic                       maint_check_nxt;
  logic           [RINGS-1:0] ring_fits_r;
  logic                       rec_fits_r;

  // ==========================================================================
  // Merged values
  // ==========================================================================

  // Address, data and strobes hold from setup to access, so the checks are made
  // at setup and registered, which keeps the strobes off PSLVERR. A consumer
  // pointer moved in the setup cycle is taken at its new value, and a producer
  // pointer only moves ahead, so a value in order at setup stays in order.
  assign setup_unit = i_sel.unit[UNIT_IDX_W-1:0];
  assign setup_ring_ctrl = ring_ctrl_word(
      i_ring[setup_unit].en, i_ring[setup_unit].policy, i_ring[setup_unit].channel_map
  );
  assign setup_rec_ctrl = rec_ctrl_word(i_rec_en, i_rec_part);
  assign setup_win_ctrl = win_word(i_shadow[i_sel.unit], WIN_CTRL);

  // Consumer pointer order, checked on every ring at once and registered per
  // ring. The access phase picks the ring, so the address decode stays off
  // the comparators and they cannot be shared behind a ring mux.
  always_comb begin
    for (int unsigned r = 0; r < RINGS; r++) begin
      hly_cons_span_t [1:0] spans;
      setup_ring_cons[r] = i_ring_cons_set[r] ? i_ring_cons[r] : i_ring[r].cons;
      setup_ring_value[r] =
          merge_ptr(setup_ring_cons[r], i_apb_pwdata[31], i_apb_pwdata[PTR_OFF_W-1:0], i_apb_pstrb);
      spans = cons_spans(setup_ring_cons[r], i_ring_prod[r], i_ring[r].size);
      setup_ring_span[r] = spans[setup_ring_value[r].wrap!=setup_ring_cons[r].wrap];
      setup_ring_fits[r] =
          cons_in_span(setup_ring_span[r], setup_ring_value[r].off, i_ring[r].size);
    end
  end

  always_comb begin
    hly_cons_span_t [1:0] spans;
    setup_rec_value =
        merge_ptr(i_rec_cons, i_apb_pwdata[31], i_apb_pwdata[PTR_OFF_W-1:0], i_apb_pstrb);
    spans = cons_spans(i_rec_cons, i_rec_prod, i_rec_size);
    setup_rec_span = spans[setup_rec_value.wrap!=i_rec_cons.wrap];
  end

  assign rec_cons_ok = cons_in_span(setup_rec_span, setup_rec_value.off, i_rec_size);
  assign setup_win_value = merge(setup_win_ctrl, i_apb_pwdata, i_byte_mask);
  assign mode_three_write = ((setup_win_value & WIN_MODE_BITS) == WIN_MODE_BITS);

  // Only a write that clears EN alone, fields compared, reaches an enabled ring
  assign setup_ring_word = merge(setup_ring_ctrl, i_apb_pwdata, i_byte_mask);
  assign setup_rec_word = merge(setup_rec_ctrl, i_apb_pwdata, i_byte_mask);
  assign ring_clears_en = ((setup_ring_word & RING_CTRL_FIELDS)
                           == (setup_ring_ctrl & ~reg_word_t'(1)));
  assign rec_clears_en = ((setup_rec_word & REC_CTRL_FIELDS) == (setup_rec_ctrl & ~reg_word_t'(1)));

  // ==========================================================================
  // Checks by register
  // ==========================================================================

  always_comb begin
    read_only_nxt       = 1'b0;
    refused_nxt         = 1'b0;
    ring_cons_check_nxt = 1'b0;
    rec_cons_check_nxt  = 1'b0;
    pend_check_nxt      = 1'b0;
    maint_check_nxt     = 1'b0;
    case (i_sel.kind)
      K_ID, K_CONFIG, K_STATUS, K_ERR_INFO, K_ERR_ADDR_LO, K_ERR_ADDR_HI, K_WIN_ACTIVE,
      K_PART_COUNT, K_CH_CLASS: begin
        read_only_nxt = 1'b1;
      end
      K_COMMIT: pend_check_nxt = 1'b1;
      K_WIN_SHADOW: begin
        pend_check_nxt = 1'b1;
        refused_nxt    = (i_sel.word[1:0] == WIN_CTRL) && mode_three_write;
      end
      K_RING: begin
        case (i_sel.word[2:0])
          RING_PROD, RING_LOSS_LO, RING_LOSS_HI: read_only_nxt = 1'b1;
          RING_CONS: ring_cons_check_nxt = 1'b1;
          RING_WMARK: refused_nxt = 1'b0;
          RING_CTRL: refused_nxt = i_ring[setup_unit].en && !ring_clears_en;
          default: refused_nxt = i_ring[setup_unit].en;
        endcase
      end
      K_REC: begin
        case (i_sel.word[2:0])
          REC_PROD:  read_only_nxt = 1'b1;
          REC_CONS:  rec_cons_check_nxt = 1'b1;
          REC_WMARK: refused_nxt = 1'b0;
          REC_CTRL:  refused_nxt = i_rec_en && !rec_clears_en;
          default:   refused_nxt = i_rec_en;
        endcase
      end
      K_CHAN:   read_only_nxt = (i_sel.word[1:0] == CH_EXPECT);
      K_MAINT: begin
        case (i_sel.word[2:0])
          MAINT_STATUS, MAINT_KEPT: read_only_nxt = 1'b1;
          // The command word reads bit 31 as zero
          MAINT_CMD: maint_check_nxt = i_apb_pstrb[3] && i_apb_pwdata[31];
          default: refused_nxt = 1'b0;
        endcase
      end
      default:  refused_nxt = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_only_r       <= 1'b0;
      refused_r         <= 1'b0;
      ring_cons_check_r <= 1'b0;
      rec_cons_check_r  <= 1'b0;
      pend_check_r      <= 1'b0;
      maint_check_r     <= 1'b0;
    end else if (i_setup) begin
      read_only_r       <= read_only_nxt;
      refused_r         <= refused_nxt;
      ring_cons_check_r <= ring_cons_check_nxt;
      rec_cons_check_r  <= rec_cons_check_nxt;
      pend_check_r      <= pend_check_nxt;
      maint_check_r     <= maint_check_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_fits_r <= '0;
      rec_fits_r  <= 1'b0;
    end else if (i_setup) begin
      ring_fits_r <= setup_ring_fits;
      rec_fits_r  <= rec_cons_ok;
    end
  end

  assign o_read_only       = read_only_r;
  assign o_refused         = refused_r;
  assign o_pend_check      = pend_check_r;
  assign o_maint_check     = maint_check_r;
  assign o_ring_cons_check = ring_cons_check_r;
  assign o_rec_cons_check  = rec_cons_check_r;
  assign o_ring_fits       = ring_fits_r;
  assign o_rec_fits        = rec_fits_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Span check against direct check
  logic [RINGS-1:0] ring_in_order;
  logic             rec_in_order;

  always_comb begin
    for (int unsigned r = 0; r < RINGS; r++) begin
      ring_in_order[r] =
          cons_in_order(setup_ring_cons[r], i_ring_prod[r], setup_ring_value[r], i_ring[r].size);
    end
    rec_in_order = cons_in_order(i_rec_cons, i_rec_prod, setup_rec_value, i_rec_size);
  end

  a_cons_span_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_setup |-> (setup_ring_fits == ring_in_order) && (rec_cons_ok == rec_in_order));

  a_refusal_has_one_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {read_only_r, refused_r, ring_cons_check_r, rec_cons_check_r, maint_check_r}
  ));
`endif

endmodule
