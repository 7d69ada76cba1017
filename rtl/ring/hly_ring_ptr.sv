// ============================================================================
// hly_ring_ptr.sv : ring pointer arithmetic with wrap bits
// ============================================================================

module hly_ring_ptr #(
    parameter int unsigned OFF_W   = 24,
    parameter int unsigned SIZE_W  = 8,
    parameter int unsigned UNIT_W  = 14,
    parameter int unsigned N_W     = 7,
    parameter int unsigned SHIFT_W = 3
) (
    input  logic [ SIZE_W-1:0] i_size,
    input  logic [SHIFT_W-1:0] i_shift,
    input  logic [    OFF_W:0] i_cons,
    input  logic [    OFF_W:0] i_prod,
    input  logic [    N_W-1:0] i_lines,
    input  logic [    OFF_W:0] i_value,
    output logic [  OFF_W-1:0] o_entries,
    output logic [    OFF_W:0] o_fill,
    output logic [    OFF_W:0] o_free,
    output logic               o_fits,
    output logic [    N_W-1:0] o_short,
    output logic [    OFF_W:0] o_next,
    output logic [    OFF_W:0] o_cons_next,
    output logic               o_order_ok
);

  // Pointers carry the wrap bit above the offset. Both offsets must lie below the
  // entries, the fill at most the entries and a burst no longer than the ring.
  // A capture segment is taken as a ring of its own, 2^i_shift of them to the
  // ring, with offsets from the segment's first line.
  typedef logic [OFF_W:0] wide_t;

  if (SIZE_W + UNIT_W > OFF_W) begin : g_width_check
    $error("hly_ring_ptr: size field does not fit the offset");
  end

  logic  [OFF_W-1:0] entries;
  logic              cons_wrap;
  logic              prod_wrap;
  logic              value_wrap;
  wide_t             cons_off;
  wide_t             prod_off;
  wide_t             value_off;
  wide_t             entries_wide;
  wide_t             lines_wide;
  wide_t             sum;
  wide_t             step;
  logic              over;

  assign entries = OFF_W'({i_size, {UNIT_W{1'b0}}}) >> i_shift;
  assign entries_wide = {1'b0, entries};
  assign lines_wide = wide_t'(i_lines);
  assign cons_wrap = i_cons[OFF_W];
  assign prod_wrap = i_prod[OFF_W];
  assign value_wrap = i_value[OFF_W];
  assign cons_off = {1'b0, i_cons[OFF_W-1:0]};
  assign prod_off = {1'b0, i_prod[OFF_W-1:0]};
  assign value_off = {1'b0, i_value[OFF_W-1:0]};

  // Fill and free space
  assign o_fill = (cons_wrap == prod_wrap) ? prod_off - cons_off : entries_wide - cons_off + prod_off;
  assign o_free = (cons_wrap == prod_wrap) ? entries_wide - prod_off + cons_off : cons_off - prod_off;

  // Burst against free space
  assign o_fits = (o_free >= lines_wide);
  assign o_short = o_fits ? '0 : i_lines - o_free[N_W-1:0];

  // Producer advanced by the burst
  assign sum = prod_off + lines_wide;
  assign over = (sum >= entries_wide);
  assign o_next = {prod_wrap ^ over, over ? OFF_W'(sum - entries_wide) : OFF_W'(sum)};

  // Consumer one ring behind
  assign o_cons_next = (o_short != '0) ? {~o_next[OFF_W], o_next[OFF_W-1:0]} : i_cons;

  // New consumer within the fill
  assign step = (cons_wrap == value_wrap) ? value_off - cons_off : entries_wide - cons_off + value_off;
  assign o_order_ok = (value_off < entries_wide) && (step <= o_fill);

  assign o_entries = entries;

endmodule
