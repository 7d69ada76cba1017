// ============================================================================
// hly_ring_ptr_prove.sv : proof wrapper for the ring pointer arithmetic
// ============================================================================

module hly_ring_ptr_prove #(
    parameter int unsigned OFF_W   = 6,
    parameter int unsigned SIZE_W  = 2,
    parameter int unsigned UNIT_W  = 4,
    parameter int unsigned N_W     = 4,
    parameter int unsigned SHIFT_W = 3
) (
    input logic               i_clk,
    input logic [ SIZE_W-1:0] i_size,
    input logic [SHIFT_W-1:0] i_shift,
    input logic [    OFF_W:0] i_cons,
    input logic [    OFF_W:0] i_prod,
    input logic [    N_W-1:0] i_lines,
    input logic [    OFF_W:0] i_value
);

  // Positions run over [0, 2E) with the wrap bit worth E, and every
  // reference value below is taken in that space. E is the segment, which is
  // the whole ring at shift 0.
  localparam int unsigned POS_W = OFF_W + 2;

  typedef logic [POS_W-1:0] pos_t;

  logic [OFF_W-1:0] entries;
  logic [  OFF_W:0] fill;
  logic [  OFF_W:0] free;
  logic             fits;
  logic [  N_W-1:0] short_lines;
  logic [  OFF_W:0] next;
  logic [  OFF_W:0] cons_next;
  logic             order_ok;

  hly_ring_ptr #(
      .OFF_W  (OFF_W),
      .SIZE_W (SIZE_W),
      .UNIT_W (UNIT_W),
      .N_W    (N_W),
      .SHIFT_W(SHIFT_W)
  ) u_ptr (
      .i_size     (i_size),
      .i_shift    (i_shift),
      .i_cons     (i_cons),
      .i_prod     (i_prod),
      .i_lines    (i_lines),
      .i_value    (i_value),
      .o_entries  (entries),
      .o_fill     (fill),
      .o_free     (free),
      .o_fits     (fits),
      .o_short    (short_lines),
      .o_next     (next),
      .o_cons_next(cons_next),
      .o_order_ok (order_ok)
  );

  // ==========================================================================
  // Reference in position space
  // ==========================================================================

  pos_t ring;
  pos_t cons_pos;
  pos_t prod_pos;
  pos_t value_pos;
  pos_t next_pos;
  pos_t lines_pos;
  pos_t ref_fill;
  pos_t ref_step;
  pos_t ref_next;
  pos_t ref_cons_next;
  pos_t after_fill;
  pos_t next_fill;
  logic legal;
  logic in_ring;

  function automatic pos_t pos_of(logic [OFF_W:0] ptr, pos_t ring_size);
    return pos_t'(ptr[OFF_W-1:0]) + (ptr[OFF_W] ? ring_size : pos_t'(0));
  endfunction

  function automatic logic [OFF_W:0] ptr_of(pos_t pos, pos_t ring_size);
    if (pos >= ring_size) begin
      return {1'b1, OFF_W'(pos - ring_size)};
    end
    return {1'b0, OFF_W'(pos)};
  endfunction

  // Forward distance from one position to another
  function automatic pos_t ahead(pos_t from, pos_t to, pos_t ring_size);
    if (to >= from) begin
      return to - from;
    end
    return to + 2 * ring_size - from;
  endfunction

  // Position moved forward, wrapping at 2E
  function automatic pos_t moved(pos_t from, pos_t step, pos_t ring_size);
    if (from + step >= 2 * ring_size) begin
      return from + step - 2 * ring_size;
    end
    return from + step;
  endfunction

  assign ring = (pos_t'(i_size) << UNIT_W) >> i_shift;
  assign cons_pos = pos_of(i_cons, ring);
  assign prod_pos = pos_of(i_prod, ring);
  assign value_pos = pos_of(i_value, ring);
  assign next_pos = pos_of(next, ring);
  assign lines_pos = pos_t'(i_lines);
  assign ref_fill = ahead(cons_pos, prod_pos, ring);
  assign ref_step = ahead(cons_pos, value_pos, ring);
  assign ref_next = moved(prod_pos, lines_pos, ring);
  assign ref_cons_next = moved(cons_pos, pos_t'(short_lines), ring);
  assign after_fill = ahead(pos_of(cons_next, ring), next_pos, ring);
  assign next_fill = ahead(cons_pos, next_pos, ring);
  assign in_ring = pos_t'(i_value[OFF_W-1:0]) < ring;

  // Pointers the ring manager can hold: offsets inside the segment, fill at
  // most the segment and a burst no longer than the segment. A shift above
  // UNIT_W would leave a segment of part of an entry, which the shipped sizes
  // never give.
  assign legal = (i_size != '0) && (i_shift <= SHIFT_W'(UNIT_W)) &&
                 (pos_t'(i_cons[OFF_W-1:0]) < ring) && (pos_t'(i_prod[OFF_W-1:0]) < ring) &&
                 (ref_fill <= ring) && (lines_pos <= ring);

  // ==========================================================================
  // Properties, immediate
  // ==========================================================================

  always_comb begin
    if (legal) begin
      p_entries : assert (pos_t'(entries) == ring);
      p_fill : assert (pos_t'(fill) == ref_fill);
      p_free_plus_fill : assert (pos_t'(free) + pos_t'(fill) == ring);
      p_fits : assert (fits == (pos_t'(free) >= lines_pos));
      p_next : assert (next == ptr_of(ref_next, ring));
      p_next_in_ring : assert (pos_t'(next[OFF_W-1:0]) < ring);
      p_advance_ordered : assert (!fits || next_fill == ref_fill + lines_pos);
      p_advance_bounded : assert (!fits || next_fill <= ring);
      p_short : assert (fits ? short_lines == '0 : pos_t'(short_lines) == lines_pos - pos_t'(free));
      p_cons_next : assert (cons_next == ptr_of(ref_cons_next, ring));
      p_overwrite_full : assert (fits || after_fill == ring);
      p_order : assert (order_ok == (in_ring && ref_step <= ref_fill));
    end
  end

  // ==========================================================================
  // Properties, concurrent
  // ==========================================================================

  a_entries :
  assert property (@(posedge i_clk) !legal || pos_t'(entries) == ring);

  a_fill :
  assert property (@(posedge i_clk) !legal || pos_t'(fill) == ref_fill);

  a_free_plus_fill :
  assert property (@(posedge i_clk) !legal || pos_t'(free) + pos_t'(fill) == ring);

  a_fits :
  assert property (@(posedge i_clk) !legal || fits == (pos_t'(free) >= lines_pos));

  a_next :
  assert property (@(posedge i_clk) !legal || next == ptr_of(ref_next, ring));

  a_next_in_ring :
  assert property (@(posedge i_clk) !legal || pos_t'(next[OFF_W-1:0]) < ring);

  a_advance_ordered :
  assert property (@(posedge i_clk) !legal || !fits || next_fill == ref_fill + lines_pos);

  a_advance_bounded :
  assert property (@(posedge i_clk) !legal || !fits || next_fill <= ring);

  a_short :
  assert property (@(posedge i_clk) !legal ||
      (fits ? short_lines == '0 : pos_t'(short_lines) == lines_pos - pos_t'(free)));

  a_cons_next :
  assert property (@(posedge i_clk) !legal || cons_next == ptr_of(ref_cons_next, ring));

  a_overwrite_full :
  assert property (@(posedge i_clk) !legal || fits || after_fill == ring);

  a_order :
  assert property (@(posedge i_clk) !legal || order_ok == (in_ring && ref_step <= ref_fill));

endmodule
