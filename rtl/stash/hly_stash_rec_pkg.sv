// ============================================================================
// hly_stash_rec_pkg.sv : stash back end slot, work and record types
// ============================================================================

package hly_stash_rec_pkg;

  import hly_pkg::*;

  localparam int unsigned REC_WORDS = LINE_W / 32;

  typedef logic [STASH_SLOT_W-1:0] slot_t;
  typedef logic [STASH_SLOT_W:0] slot_ptr_t;

  // ==========================================================================
  // Record of a slot
  // ==========================================================================

  typedef struct packed {
    logic [31:0]        seq;
    logic [CHAN_W-1:0]  channel;
    hly_class_e         cls;
    hly_drop_e          drop;
    ring_t              ring;
    logic [63:0]        timestamp;
    logic [12:0]        length;
    logic [BEATS_W-1:0] beats;
    logic [31:0]        lost;
    ring_off_t          off;
    logic [31:0]        crc;
    logic [31:0]        crc_calc;
    seg_t               seg;
    logic               trig_burst;
    logic               end_burst;
  } hly_rec_body_t;

  typedef struct packed {
    hly_rec_body_t body;
    la_t           rec_la;
    part_t         rec_part;
  } hly_rec_fields_t;

  // ==========================================================================
  // Staging read work
  // ==========================================================================

  typedef struct packed {
    slot_t        slot;
    logic         stored;
    stage_idx_t   first;
    burst_lines_t lines;
    la_t          ring_la;
    ring_off_t    off;
    ring_off_t    seg_base;
    ring_off_t    seg_end;
    part_t        part;
    logic         iso;
    logic         nt;
  } hly_stage_work_t;

  // Line fields during staging read
  typedef struct packed {
    slot_t slot;
    la_t   la;
    part_t part;
    logic  iso;
    logic  nt;
  } hly_line_side_t;

  // ==========================================================================
  // Record layout
  // ==========================================================================

  function automatic line_t record_line(hly_rec_body_t fields);
    logic [REC_WORDS-1:0][31:0] words;
    words    = '0;
    words[0] = fields.seq;
    words[1] = {13'd0, fields.ring, 4'd0, fields.drop, 1'b0, fields.cls, fields.channel};
    words[2] = fields.timestamp[31:0];
    words[3] = fields.timestamp[63:32];
    words[4] = 32'(fields.length);
    words[5] = 32'({fields.beats, 6'd0});
    words[6] = fields.lost;
    words[7] = 32'(fields.off);
    words[8] = fields.crc;
    words[9] = fields.crc_calc;
    words[10] = {22'd0, fields.end_burst, fields.trig_burst, 4'd0, fields.seg};
    return line_t'(words);
  endfunction

endpackage
