// ============================================================================
// hly_regs_ring.sv : ring, record ring and channel registers
// ============================================================================

module hly_regs_ring
  import hly_pkg::*;
  import hly_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register access
    input  logic      i_write,
    input  reg_sel_t  i_sel,
    input  reg_word_t i_value,
    output reg_word_t o_rdata,

    // Rings
    output hly_ring_cfg_t [RINGS-1:0]              o_ring,
    input  hly_ring_ptr_t [RINGS-1:0]              i_ring_prod,
    input  logic          [RINGS-1:0]              i_ring_cons_set,
    input  hly_ring_ptr_t [RINGS-1:0]              i_ring_cons,
    input  logic          [RINGS-1:0][COUNT_W-1:0] i_ring_loss,
    input  logic          [RINGS-1:0]              i_ring_inflight,

    // Record rings, one per stash port
    output hly_rec_cfg_t  [STASH_PORTS-1:0] o_rec,
    input  hly_ring_ptr_t [STASH_PORTS-1:0] i_rec_prod,

    // Channels
    output hly_chan_cfg_t [CHANNELS-1:0]             o_chan,
    input  logic          [CHANNELS-1:0][SEQ_W-1:0] i_ch_expect,

    // Rings whose window lines are never consumed, in step with the rings
    output logic [RINGS-1:0] o_overwrite_nxt,

    // Watermark causes
    output logic                   o_ring_wmark,
    output logic [STASH_PORTS-1:0] o_rec_wmark
);

  localparam hly_ring_cfg_t RING_RESET = '{
      en: 1'b0,
      policy: POLICY_BACKPRESSURE,
      port: 1'b0,
      channel_map: '0,
      base: '0,
      size: RING_SIZE_W'(1),
      cons: '0,
      wmark: '0
  };

  localparam hly_rec_cfg_t REC_RESET = '{
      en: 1'b0,
      part: '0,
      base: '0,
      size: RING_SIZE_W'(1),
      cons: '0,
      wmark: '0
  };

  hly_ring_cfg_t [      RINGS-1:0] ring_r;
  hly_ring_cfg_t [      RINGS-1:0] ring_nxt;
  hly_rec_cfg_t  [STASH_PORTS-1:0] rec_r;
  hly_rec_cfg_t  [STASH_PORTS-1:0] rec_nxt;
  hly_chan_cfg_t [   CHANNELS-1:0] chan_r;
  hly_chan_cfg_t [   CHANNELS-1:0] chan_nxt;

  reg_layout_t                     value;
  unit_idx_t                       unit;
  logic                            port;
  logic          [     CHAN_W-1:0] channel;
  hly_ring_ptr_t                   cons_value;
  logic                            ring_write;
  logic                            rec_write;
  logic                            chan_write;

  // Record ring fields that the watermark checks read
  logic          [STASH_PORTS-1:0] rec_en;
  ring_size_t    [STASH_PORTS-1:0] rec_size;
  hly_ring_ptr_t [STASH_PORTS-1:0] rec_cons;
  ptr_off_t      [STASH_PORTS-1:0] rec_wmark;

  assign value      = i_value;
  assign unit       = i_sel.unit[UNIT_IDX_W-1:0];
  assign port       = i_sel.unit[0];
  assign channel    = i_sel.unit[CHAN_W-1:0];
  assign cons_value = ptr_from_word(value.ring_ptr);
  assign ring_write = i_write && (i_sel.kind == K_RING);
  assign rec_write  = i_write && (i_sel.kind == K_REC);
  assign chan_write = i_write && (i_sel.kind == K_CHAN);

  // ==========================================================================
  // Read words
  // ==========================================================================

  always_comb begin
    o_rdata = '0;
    case (i_sel.kind)
      K_RING: begin
        case (i_sel.word[2:0])
          RING_CTRL: begin
            o_rdata = ring_ctrl_word(ring_r[unit], i_ring_inflight[unit]);
          end
          RING_BASE:    o_rdata = reg_pa_mb_t'{pa: ring_r[unit].base, default: '0};
          RING_SIZE:    o_rdata = reg_ring_size_t'{size: ring_r[unit].size, default: '0};
          RING_PROD:    o_rdata = ptr_word(i_ring_prod[unit]);
          RING_CONS:    o_rdata = ptr_word(ring_r[unit].cons);
          RING_WMARK:   o_rdata = reg_ring_wmark_t'{fill_level: ring_r[unit].wmark, default: '0};
          RING_LOSS_LO: o_rdata = count_word(i_ring_loss[unit], 1'b0);
          default:      o_rdata = count_word(i_ring_loss[unit], 1'b1);
        endcase
      end
      K_REC: begin
        case (i_sel.word[2:0])
          REC_CTRL: o_rdata = rec_ctrl_word(rec_r[port].en, rec_r[port].part);
          REC_BASE: o_rdata = reg_pa_mb_t'{pa: rec_r[port].base, default: '0};
          REC_SIZE: o_rdata = reg_ring_size_t'{size: rec_r[port].size, default: '0};
          REC_PROD: o_rdata = ptr_word(i_rec_prod[port]);
          REC_CONS: o_rdata = ptr_word(rec_r[port].cons);
          default:  o_rdata = reg_ring_wmark_t'{fill_level: rec_r[port].wmark, default: '0};
        endcase
      end
      K_CHAN: begin
        case (i_sel.word[1:0])
          CH_CTRL:      o_rdata = reg_ch_ctrl_t'{en: chan_r[channel].en, default: '0};
          CH_START_SEQ: o_rdata = chan_r[channel].start_seq;
          default:      o_rdata = i_ch_expect[channel];
        endcase
      end
      default: o_rdata = '0;
    endcase
  end

  // ==========================================================================
  // Register writes
  // ==========================================================================

  always_comb begin
    ring_nxt = ring_r;
    rec_nxt  = rec_r;
    chan_nxt = chan_r;
    for (int unsigned ch = 0; ch < CHANNELS; ch++) begin
      chan_nxt[ch].resync = 1'b0;
    end

    // Rings
    if (ring_write) begin
      case (i_sel.word[2:0])
        RING_CTRL: begin
          ring_nxt[unit].en          = value.ring_ctrl.en;
          ring_nxt[unit].policy      = value.ring_ctrl.policy;
          ring_nxt[unit].port        = value.ring_ctrl.port;
          ring_nxt[unit].channel_map = value.ring_ctrl.channel_map;
          if (value.ring_ctrl.en && !ring_r[unit].en) begin
            ring_nxt[unit].cons = '0;
          end
        end
        RING_BASE:  ring_nxt[unit].base = value.pa_mb.pa;
        RING_SIZE:  ring_nxt[unit].size = value.ring_size.size;
        RING_CONS:  ring_nxt[unit].cons = cons_value;
        RING_WMARK: ring_nxt[unit].wmark = value.ring_wmark.fill_level;
        default:    ring_nxt[unit].wmark = ring_r[unit].wmark;
      endcase
    end

    // Overwrite moves of RING_CONS
    for (int unsigned r = 0; r < RINGS; r++) begin
      if (i_ring_cons_set[r]) begin
        ring_nxt[r].cons = i_ring_cons[r];
      end
    end

    // Record rings
    if (rec_write) begin
      case (i_sel.word[2:0])
        REC_CTRL: begin
          rec_nxt[port].en   = value.rec_ctrl.en;
          rec_nxt[port].part = value.rec_ctrl.part;
          if (value.rec_ctrl.en && !rec_r[port].en) begin
            rec_nxt[port].cons = '0;
          end
        end
        REC_BASE:  rec_nxt[port].base = value.pa_mb.pa;
        REC_SIZE:  rec_nxt[port].size = value.ring_size.size;
        REC_CONS:  rec_nxt[port].cons = cons_value;
        REC_WMARK: rec_nxt[port].wmark = value.ring_wmark.fill_level;
        default:   rec_nxt[port].wmark = rec_r[port].wmark;
      endcase
    end

    // Channels
    if (chan_write) begin
      if (i_sel.word[1:0] == CH_CTRL) begin
        chan_nxt[channel].en     = value.ch_ctrl.en;
        chan_nxt[channel].resync = value.ch_ctrl.resync;
      end else begin
        chan_nxt[channel].start_seq = i_value;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_r <= {RINGS{RING_RESET}};
      rec_r  <= {STASH_PORTS{REC_RESET}};
      chan_r <= '0;
    end else begin
      ring_r <= ring_nxt;
      rec_r  <= rec_nxt;
      chan_r <= chan_nxt;
    end
  end

  // ==========================================================================
  // Watermarks
  // ==========================================================================

  always_comb begin
    for (int unsigned p = 0; p < STASH_PORTS; p++) begin
      rec_en[p]    = rec_r[p].en;
      rec_size[p]  = rec_r[p].size;
      rec_cons[p]  = rec_r[p].cons;
      rec_wmark[p] = rec_r[p].wmark;
    end
  end

  hly_regs_wmark u_wmark (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ring      (ring_r),
      .i_ring_prod (i_ring_prod),
      .i_rec_en    (rec_en),
      .i_rec_size  (rec_size),
      .i_rec_cons  (rec_cons),
      .i_rec_wmark (rec_wmark),
      .i_rec_prod  (i_rec_prod),
      .o_ring_wmark(o_ring_wmark),
      .o_rec_wmark (o_rec_wmark)
  );

  always_comb begin
    for (int unsigned r = 0; r < RINGS; r++) begin
      o_overwrite_nxt[r] = ring_nxt[r].policy inside {POLICY_OVERWRITE, POLICY_CAPTURE};
    end
  end

  assign o_ring = ring_r;
  assign o_rec  = rec_r;
  assign o_chan = chan_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The register block refuses a consumer write that meets a move
  a_no_cons_write_on_move :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ring_write && (i_sel.word[2:0] == RING_CONS) |-> !i_ring_cons_set[unit]);

  a_enable_clears_cons :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ring_write && (i_sel.word[2:0] == RING_CTRL) && value.ring_ctrl.en && !ring_r[unit].en
      && !i_ring_cons_set[unit] ##1 $past(i_rst_n) |-> ring_r[$past(unit)].cons == '0);

  a_port_moves_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ring_write && (i_sel.word[2:0] == RING_CTRL) && (value.ring_ctrl.port != ring_r[unit].port)
      |-> !ring_r[unit].en && !i_ring_inflight[unit]);

  a_rec_enable_clears_cons :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_write && (i_sel.word[2:0] == REC_CTRL) && value.rec_ctrl.en && !rec_r[port].en
      ##1 $past(i_rst_n) |-> rec_r[$past(port)].cons == '0);
`endif

endmodule
