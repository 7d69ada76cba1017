// ============================================================================
// hly_regs_pkg.sv : register map and register unit settings
// ============================================================================

package hly_regs_pkg;

  import hly_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned PTR_OFF_W = 24;
  localparam int unsigned RING_SIZE_W = 8;
  localparam int unsigned LINES_MB_W = 14;
  localparam int unsigned CLASSES = 5;
  localparam int unsigned COUNT_W = 64;
  localparam int unsigned SEQ_W = 32;
  localparam int unsigned ERR_COUNT_W = 31;

  localparam age_t AGE_LIMIT_RESET = age_t'(64);
  localparam logic [COALESCE_W-1:0] COALESCE_WAIT_RESET = COALESCE_W'(8);

  localparam logic [31:0] ID_VALUE = 32'h484C_5901;

  // ==========================================================================
  // Register map
  // ==========================================================================

  // Word offsets inside each block
  localparam logic [1:0] WIN_CTRL = 2'd0;
  localparam logic [1:0] WIN_BASE = 2'd1;
  localparam logic [1:0] WIN_LIMIT = 2'd2;
  localparam logic [1:0] WIN_REMAP = 2'd3;

  localparam logic [2:0] RING_CTRL = 3'd0;
  localparam logic [2:0] RING_BASE = 3'd1;
  localparam logic [2:0] RING_SIZE = 3'd2;
  localparam logic [2:0] RING_PROD = 3'd3;
  localparam logic [2:0] RING_CONS = 3'd4;
  localparam logic [2:0] RING_WMARK = 3'd5;
  localparam logic [2:0] RING_LOSS_LO = 3'd6;
  localparam logic [2:0] RING_LOSS_HI = 3'd7;

  localparam logic [2:0] REC_CTRL = 3'd0;
  localparam logic [2:0] REC_BASE = 3'd1;
  localparam logic [2:0] REC_SIZE = 3'd2;
  localparam logic [2:0] REC_PROD = 3'd3;
  localparam logic [2:0] REC_CONS = 3'd4;
  localparam logic [2:0] REC_WMARK = 3'd5;

  localparam logic [1:0] CH_CTRL = 2'd0;
  localparam logic [1:0] CH_START_SEQ = 2'd1;
  localparam logic [1:0] CH_EXPECT = 2'd2;

  localparam logic [2:0] MAINT_CMD = 3'd0;
  localparam logic [2:0] MAINT_START_LO = 3'd1;
  localparam logic [2:0] MAINT_START_HI = 3'd2;
  localparam logic [2:0] MAINT_END_LO = 3'd3;
  localparam logic [2:0] MAINT_END_HI = 3'd4;
  localparam logic [2:0] MAINT_STATUS = 3'd5;
  localparam logic [2:0] MAINT_KEPT = 3'd6;

  // Implemented interrupt cause bits
  localparam logic [31:0] INT_MASK = ((32'd1 << ERR_CAUSES) - 32'd1) | (32'h1F << INT_COMMIT_DONE);

  // ==========================================================================
  // Ring pointers
  // ==========================================================================

  typedef logic [RING_SIZE_W-1:0] ring_size_t;
  typedef logic [PTR_OFF_W-1:0] ptr_off_t;

  // Line (or record) offset with the wrap bit, as in RING_PROD and RING_CONS
  typedef struct packed {
    logic                 wrap;
    logic [PTR_OFF_W-1:0] off;
  } hly_ring_ptr_t;

  // Entries in a ring of size_mb MiB (lines and records are both 64 bytes)
  function automatic logic [PTR_OFF_W-1:0] ring_entries(logic [RING_SIZE_W-1:0] size_mb);
    return PTR_OFF_W'({size_mb, {LINES_MB_W{1'b0}}});
  endfunction

  // Forward pointer distance
  function automatic logic [PTR_OFF_W:0] ring_distance(hly_ring_ptr_t from, hly_ring_ptr_t to,
                                                       logic [PTR_OFF_W-1:0] entries);
    if (from.wrap == to.wrap) begin
      return {1'b0, to.off} - {1'b0, from.off};
    end
    return {1'b0, entries} - {1'b0, from.off} + {1'b0, to.off};
  endfunction

  // ==========================================================================
  // Settings and status of the stash, ring, maintenance and event units
  // ==========================================================================

  // The ring manager clears its producer pointer when en rises
  typedef struct packed {
    logic                     en;
    hly_policy_e              policy;
    logic                     port;
    logic [PORT_CHANNELS-1:0] channel_map;
    mb_t                    base;
    logic [RING_SIZE_W-1:0] size;
    hly_ring_ptr_t          cons;
    logic [PTR_OFF_W-1:0]   wmark;
  } hly_ring_cfg_t;

  typedef struct packed {
    logic                   en;
    part_t                  part;
    mb_t                    base;
    logic [RING_SIZE_W-1:0] size;
    hly_ring_ptr_t          cons;
    logic [PTR_OFF_W-1:0]   wmark;
  } hly_rec_cfg_t;

  // Record ring settings read by the ring manager
  typedef struct packed {
    logic                   en;
    part_t                  part;
    mb_t                    base;
    logic [RING_SIZE_W-1:0] size;
    hly_ring_ptr_t          cons;
  } hly_rec_ring_t;

  // resync is a one-cycle pulse
  typedef struct packed {
    logic             en;
    logic             resync;
    logic [SEQ_W-1:0] start_seq;
  } hly_chan_cfg_t;

  typedef enum logic [1:0] {
    MAINT_OP_NONE      = 2'd0,
    MAINT_OP_CLEAN     = 2'd1,
    MAINT_OP_INVAL     = 2'd2,
    MAINT_OP_CLEAN_INV = 2'd3
  } hly_maint_op_e;

  typedef enum logic [1:0] {
    MAINT_SCOPE_RANGE = 2'd0,
    MAINT_SCOPE_PART  = 2'd1,
    MAINT_SCOPE_ALL   = 2'd2,
    MAINT_SCOPE_RSVD  = 2'd3
  } hly_maint_scope_e;

  // start is a one-cycle pulse, and the engine raises busy from the next cycle
  typedef struct packed {
    logic             start;
    hly_maint_op_e    op;
    hly_maint_scope_e scope;
    part_t            part;
    la_t              first;
    la_t              last;
  } hly_maint_cmd_t;

  // Snapshot of one partition's memory lines at one port
  typedef struct packed {
    logic [COUNT_W-1:0] rd;
    logic [COUNT_W-1:0] wr;
  } hly_mem_count_t;

  // Snapshot of one partition's counters
  typedef struct packed {
    logic [COUNT_W-1:0] occ;
    logic [COUNT_W-1:0] hit;
    logic [COUNT_W-1:0] miss;
  } hly_part_count_t;

  // ==========================================================================
  // Register decode
  // ==========================================================================

  typedef logic [APB_DATA_W-1:0] reg_word_t;

  typedef enum logic [4:0] {
    K_NONE,
    K_ID,
    K_CONFIG,
    K_STATUS,
    K_COMMIT,
    K_AGE_LIMIT,
    K_COALESCE,
    K_SCRUB,
    K_INT_CAUSE,
    K_INT_ENABLE,
    K_ERR_INFO,
    K_ERR_ADDR_LO,
    K_ERR_ADDR_HI,
    K_ERR_COUNT,
    K_PART_MASK,
    K_WIN_SHADOW,
    K_WIN_ACTIVE,
    K_RING,
    K_REC,
    K_CHAN,
    K_MAINT,
    K_SNAPSHOT,
    K_PART_COUNT,
    K_CH_CLASS,
    K_BW_CTRL,
    K_MEM_LINES
  } reg_kind_e;

  // Ring or partition number of a register group. Channels take the whole
  // unit field and record rings its lowest bit.
  localparam int unsigned UNIT_IDX_W = 3;

  typedef logic [UNIT_IDX_W-1:0] unit_idx_t;

  // Decoded register
  typedef struct packed {
    reg_kind_e  kind;
    logic [3:0] unit;
    logic [3:0] word;
  } reg_sel_t;

  function automatic reg_sel_t decode(logic [APB_ADDR_W-1:2] addr);
    reg_sel_t result;
    result = '{kind: K_NONE, unit: '0, word: '0};
    if (addr[15:12] == 4'h0) begin
      case (addr[11:8])
        4'h0: begin
          case (addr[7:2])
            6'h00:   result.kind = K_ID;
            6'h01:   result.kind = K_CONFIG;
            6'h02:   result.kind = K_STATUS;
            6'h03:   result.kind = K_COMMIT;
            6'h04:   result.kind = K_AGE_LIMIT;
            6'h05:   result.kind = K_COALESCE;
            6'h06:   result.kind = K_SCRUB;
            6'h08:   result.kind = K_INT_CAUSE;
            6'h09:   result.kind = K_INT_ENABLE;
            6'h0C:   result.kind = K_ERR_INFO;
            6'h0D:   result.kind = K_ERR_ADDR_LO;
            6'h0E:   result.kind = K_ERR_ADDR_HI;
            6'h0F:   result.kind = K_ERR_COUNT;
            default: result.kind = K_NONE;
          endcase
          if (addr[7:5] == 3'b010) begin
            result.kind = K_PART_MASK;
            result.unit = {1'b0, addr[4:2]};
          end
          if (addr[7:5] == 3'b110) begin
            result.kind = K_BW_CTRL;
            result.unit = {1'b0, addr[4:2]};
          end
        end
        4'h1, 4'h2: begin
          result.kind = (addr[9:8] == 2'h1) ? K_WIN_SHADOW : K_WIN_ACTIVE;
          result.unit = addr[7:4];
          result.word = {2'b0, addr[3:2]};
        end
        4'h4: begin
          result.kind = K_RING;
          result.unit = {1'b0, addr[7:5]};
          result.word = {1'b0, addr[4:2]};
        end
        4'h5: begin
          if (addr[7:5] < 3'(STASH_PORTS) && addr[4:2] <= REC_WMARK) begin
            result.kind = K_REC;
            result.unit = {3'b0, addr[5]};
            result.word = {1'b0, addr[4:2]};
          end
        end
        4'h6: begin
          if (addr[3:2] != 2'h3) begin
            result.kind = K_CHAN;
            result.unit = addr[7:4];
            result.word = {2'b0, addr[3:2]};
          end
        end
        4'h7: begin
          if (addr[7:2] <= 6'h06) begin
            result.kind = K_MAINT;
            result.word = {1'b0, addr[4:2]};
          end
        end
        4'h8: begin
          if (addr[7:2] == 6'h00) begin
            result.kind = K_SNAPSHOT;
          end
        end
        4'h9: begin
          if (addr[4:2] <= 3'h5) begin
            result.kind = K_PART_COUNT;
            result.unit = {1'b0, addr[7:5]};
            result.word = {1'b0, addr[4:2]};
          end
        end
        // Channels 8 to 15 sit 0x400 above channels 0 to 7, past the memory line counters
        4'hA, 4'hB, 4'hE, 4'hF: begin
          if (addr[5:3] < 3'(CLASSES)) begin
            result.kind = K_CH_CLASS;
            result.unit = {addr[10], addr[8:6]};
            result.word = addr[5:2];
          end
        end
        4'hC, 4'hD: begin
          if (!addr[4]) begin
            result.kind = K_MEM_LINES;
            result.unit = {1'b0, addr[8:6]};
            result.word = {1'b0, addr[5], addr[3:2]};
          end
        end
        default: result.kind = K_NONE;
      endcase
    end
    return result;
  endfunction

  // ==========================================================================
  // Field packing
  // ==========================================================================

  function automatic reg_word_t win_word(hly_win_t win, logic [1:0] word);
    case (word)
      WIN_CTRL: begin
        return {
          19'd0, win.discard, win.nt, win.ring, win.part, win.iso, win.mode, win.cacheable, win.en
        };
      end
      WIN_BASE:  return reg_word_t'(win.base);
      WIN_LIMIT: return reg_word_t'(win.limit);
      WIN_REMAP: return reg_word_t'(win.remap);
      default:   return '0;
    endcase
  endfunction

  function automatic hly_win_t win_write(hly_win_t win, logic [1:0] word, logic [MB_W-1:0] value);
    hly_win_t result;
    result = win;
    case (word)
      WIN_CTRL: begin
        result.en        = value[0];
        result.cacheable = value[1];
        result.mode      = hly_mode_e'(value[3:2]);
        result.iso       = value[4];
        result.part      = value[7:5];
        result.ring      = value[10:8];
        result.nt        = value[11];
        result.discard   = value[12];
      end
      WIN_BASE:  result.base = value[MB_W-1:0];
      WIN_LIMIT: result.limit = value[MB_W-1:0];
      WIN_REMAP: result.remap = value[MB_W-1:0];
      default:   result = win;
    endcase
    return result;
  endfunction

  function automatic reg_word_t ptr_word(hly_ring_ptr_t ptr);
    return {ptr.wrap, 7'd0, ptr.off};
  endfunction

  function automatic reg_word_t ring_ctrl_word(logic en, logic [1:0] policy, logic port,
                                               logic [PORT_CHANNELS-1:0] channel_map,
                                               logic inflight);
    return {15'd0, inflight, channel_map, 4'd0, port, policy, en};
  endfunction

  function automatic reg_word_t rec_ctrl_word(logic en, part_t part);
    return {24'd0, part, 4'd0, en};
  endfunction

  function automatic reg_word_t bw_word(hly_bw_cfg_t bw);
    return {6'd0, bw.burst, 2'd0, bw.rate, bw.mode};
  endfunction

  // Settings under which a partition could never read again
  function automatic logic bw_refused(hly_bw_cfg_t bw);
    return (bw.mode == BW_RSVD) || ((bw.mode == BW_HARD) && (bw.rate == '0))
        || ((bw.mode != BW_OFF) && (bw.burst == '0));
  endfunction

  function automatic reg_word_t count_word(logic [COUNT_W-1:0] count, logic high);
    return high ? count[63:32] : count[31:0];
  endfunction

  // A new consumer pointer must lie from the consumer to the producer in ring order
  function automatic logic cons_in_order(hly_ring_ptr_t cons, hly_ring_ptr_t prod,
                                         hly_ring_ptr_t value, logic [RING_SIZE_W-1:0] size);
    logic [PTR_OFF_W-1:0] entries;
    logic [  PTR_OFF_W:0] step;
    logic [  PTR_OFF_W:0] fill;
    entries = ring_entries(size);
    step    = ring_distance(cons, value, entries);
    fill    = ring_distance(cons, prod, entries);
    return (value.off < entries) && (step <= fill);
  endfunction

  // The same check as bounds on the written offset, one per wrap case of the
  // value. The bounds depend on the ring alone, so the write data meets only
  // comparators. Past the modulus the span wraps round, and the offset then
  // has to pass only one of its bounds.
  typedef struct packed {
    logic [PTR_OFF_W:0] first;
    logic [PTR_OFF_W:0] last;
    logic               wraps;
  } hly_cons_span_t;

  function automatic hly_cons_span_t [1:0] cons_spans(hly_ring_ptr_t cons, hly_ring_ptr_t prod,
                                                      logic [RING_SIZE_W-1:0] size);
    hly_cons_span_t [        1:0] result;
    logic           [PTR_OFF_W:0] entries;
    logic           [PTR_OFF_W:0] base;
    logic           [PTR_OFF_W:0] reach;
    logic                         reach_low;
    logic                         base_inside;
    entries         = {1'b0, ring_entries(size)};
    base            = {1'b0, cons.off};
    reach           = {1'b0, prod.off} + ((prod.wrap != cons.wrap) ? entries : '0);
    reach_low       = reach < base;
    base_inside     = base < entries;
    result[0].first = base;
    result[0].last  = reach;
    result[0].wraps = reach_low;
    result[1].first = base - entries;
    result[1].last  = reach - entries;
    result[1].wraps = (reach >= entries) ? (reach_low || base_inside) : (reach_low && base_inside);
    return result;
  endfunction

  function automatic logic cons_in_span(hly_cons_span_t span, logic [PTR_OFF_W-1:0] off,
                                        logic [RING_SIZE_W-1:0] size);
    logic above;
    logic below;
    above = {1'b0, off} >= span.first;
    below = {1'b0, off} <= span.last;
    return (off < ring_entries(size)) && (span.wraps ? (above || below) : (above && below));
  endfunction

  function automatic reg_word_t merge(reg_word_t old, reg_word_t value, reg_word_t mask);
    return (old & ~mask) | (value & mask);
  endfunction

  // Pointer write with byte strobes, offset in bytes 0 to 2 and wrap in byte 3
  function automatic hly_ring_ptr_t merge_ptr(hly_ring_ptr_t ptr, logic wrap,
                                              logic [PTR_OFF_W-1:0] off, logic [3:0] strb);
    hly_ring_ptr_t result;
    result = ptr;
    for (int unsigned lane = 0; lane < PTR_OFF_W / 8; lane++) begin
      if (strb[lane]) begin
        result.off[lane*8+:8] = off[lane*8+:8];
      end
    end
    if (strb[3]) begin
      result.wrap = wrap;
    end
    return result;
  endfunction

  function automatic hly_rec_ring_t rec_ring(hly_rec_cfg_t rec);
    return '{en: rec.en, part: rec.part, base: rec.base, size: rec.size, cons: rec.cons};
  endfunction

endpackage
