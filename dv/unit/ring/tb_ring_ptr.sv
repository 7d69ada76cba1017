// ============================================================================
// tb_ring_ptr.sv : ring pointer arithmetic against a position model
// ============================================================================

module tb_ring_ptr;

  localparam int unsigned OFF_W = 24;
  localparam int unsigned SIZE_W = 8;
  localparam int unsigned UNIT_W = 14;
  localparam int unsigned N_W = 7;
  localparam int unsigned MAX_LINES = 64;
  localparam int unsigned CASES = 40000;
  localparam int unsigned PROVE_CYCLES = 40000;

  typedef logic [OFF_W:0] ptr_t;

  logic [SIZE_W-1:0] size;
  logic [       2:0] shift;
  ptr_t              cons;
  ptr_t              prod;
  logic [   N_W-1:0] lines;
  ptr_t              value;
  logic [ OFF_W-1:0] entries;
  ptr_t              fill;
  ptr_t              free;
  logic              fits;
  logic [   N_W-1:0] short_lines;
  ptr_t              next;
  ptr_t              cons_next;
  logic              order_ok;
  int                errors;

  hly_ring_ptr #(
      .OFF_W (OFF_W),
      .SIZE_W(SIZE_W),
      .UNIT_W(UNIT_W),
      .N_W   (N_W)
  ) u_dut (
      .i_size     (size),
      .i_shift    (shift),
      .i_cons     (cons),
      .i_prod     (prod),
      .i_lines    (lines),
      .i_value    (value),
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
  // Proof wrapper at the proof's sizes
  // ==========================================================================

  localparam int unsigned P_OFF_W = 6;
  localparam int unsigned P_SIZE_W = 2;
  localparam int unsigned P_UNIT_W = 4;
  localparam int unsigned P_N_W = 4;

  typedef logic [P_OFF_W:0] p_ptr_t;

  logic                  clk = 1'b0;
  logic   [P_SIZE_W-1:0] p_size;
  logic   [         2:0] p_shift;
  p_ptr_t                p_cons;
  p_ptr_t                p_prod;
  logic   [   P_N_W-1:0] p_lines;
  p_ptr_t                p_value;
  int                    p_legal;
  int                    p_segment;

  always #1 clk = ~clk;

  hly_ring_ptr_prove #(
      .OFF_W  (P_OFF_W),
      .SIZE_W (P_SIZE_W),
      .UNIT_W (P_UNIT_W),
      .N_W    (P_N_W),
      .SHIFT_W(3)
  ) u_prove (
      .i_clk  (clk),
      .i_size (p_size),
      .i_shift(p_shift),
      .i_cons (p_cons),
      .i_prod (p_prod),
      .i_lines(p_lines),
      .i_value(p_value)
  );

  always @(posedge clk) begin
    if (u_prove.legal) begin
      p_legal++;
      if (p_shift != '0) begin
        p_segment++;
      end
    end
  end

  function automatic p_ptr_t p_ptr_of(int pos, int ring);
    p_ptr_t result;
    result[P_OFF_W] = (pos >= ring);
    result[P_OFF_W-1:0] = P_OFF_W'(pos % ring);
    return result;
  endfunction

  // Mostly legal pointers of a random ring or segment, now and then any value
  task automatic prove_cycles();
    int ring;
    int c;
    int f;
    for (int unsigned i = 0; i < PROVE_CYCLES; i++) begin
      @(negedge clk);
      p_size  = P_SIZE_W'($urandom_range(3, 1));
      p_shift = 3'($urandom_range(4));
      ring    = (int'(p_size) << P_UNIT_W) >> p_shift;
      c       = $urandom_range(2 * ring - 1);
      f       = $urandom_range(ring);
      p_cons  = p_ptr_of(c, ring);
      p_prod  = p_ptr_of((c + f) % (2 * ring), ring);
      p_lines = P_N_W'($urandom_range((ring < 15) ? ring : 15));
      p_value = p_ptr_of($urandom_range(2 * ring - 1), ring);
      if ($urandom_range(7) == 0) begin
        p_value[P_OFF_W-1:0] = P_OFF_W'($urandom());
      end
      if ($urandom_range(15) == 0) begin
        {p_size, p_shift, p_cons, p_prod, p_lines} = $urandom();
      end
    end
    @(negedge clk);
  endtask

  // ==========================================================================
  // Position model
  // ==========================================================================

  // A pointer is a position in [0, 2E): the offset plus E when the wrap bit is set
  function automatic longint pos_of(ptr_t ptr, longint ring);
    return longint'(ptr[OFF_W-1:0]) + (ptr[OFF_W] ? ring : 0);
  endfunction

  function automatic ptr_t ptr_of(longint pos, longint ring);
    ptr_t result;
    result[OFF_W] = (pos >= ring);
    result[OFF_W-1:0] = OFF_W'(pos % ring);
    return result;
  endfunction

  task automatic check_case(string kind);
    longint ring;
    longint c;
    longint p;
    longint m_fill;
    longint m_free;
    longint m_short;
    longint v_step;
    bit     m_fits;
    bit     m_order;
    ptr_t   m_next;
    ptr_t   m_cons_next;
    #1;
    ring        = (longint'(size) * (longint'(1) << UNIT_W)) >> shift;
    c           = pos_of(cons, ring);
    p           = pos_of(prod, ring);
    m_fill      = (p - c + 2 * ring) % (2 * ring);
    m_free      = ring - m_fill;
    m_fits      = (m_free >= longint'(lines));
    m_short     = m_fits ? 0 : longint'(lines) - m_free;
    m_next      = ptr_of((p + longint'(lines)) % (2 * ring), ring);
    m_cons_next = (m_short > 0) ? ptr_of((c + m_short) % (2 * ring), ring) : cons;
    m_order     = 1'b0;
    if (longint'(value[OFF_W-1:0]) < ring) begin
      v_step  = (pos_of(value, ring) - c + 2 * ring) % (2 * ring);
      m_order = (v_step <= m_fill);
    end
    if (longint'(entries) != ring || longint'(fill) != m_fill || longint'(free) != m_free ||
        fits != m_fits || longint'(short_lines) != m_short || next != m_next ||
        cons_next != m_cons_next || order_ok != m_order) begin
      errors++;
      if (errors < 10) begin
        $error(
            "%s: size %0d shift %0d cons %h prod %h lines %0d value %h: entries %0d fill %0d free %0d fits %0b short %0d next %h cons_next %h order %0b, model fill %0d free %0d fits %0b short %0d next %h cons_next %h order %0b",
            kind, size, shift, cons, prod, lines, value, entries, fill, free, fits, short_lines,
            next, cons_next, order_ok, m_fill, m_free, m_fits, m_short, m_next, m_cons_next,
            m_order);
      end
    end
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================

  // Random ring or capture segment, consumer and fill, with the fill often at
  // an edge
  task automatic random_case();
    longint ring;
    longint c;
    longint f;
    longint v;
    int     pick;
    size = SIZE_W'($urandom_range(255, 1));
    if ($urandom_range(3) == 0) begin
      size = SIZE_W'($urandom_range(2, 1));
    end
    shift = ($urandom_range(1) == 0) ? 3'd0 : 3'($urandom_range(4, 1));
    ring  = (longint'(size) * (longint'(1) << UNIT_W)) >> shift;
    pick  = $urandom_range(5);
    case (pick)
      0: c = 0;
      1: c = ring - 1;
      2: c = ring;
      3: c = 2 * ring - 1 - longint'($urandom_range(70));
      default: c = longint'({$urandom(), $urandom()} % (2 * ring));
    endcase
    pick = $urandom_range(6);
    case (pick)
      0: f = 0;
      1: f = ring;
      2: f = ring - longint'($urandom_range(MAX_LINES));
      3: f = longint'($urandom_range(MAX_LINES));
      default: f = longint'({$urandom(), $urandom()} % (ring + 1));
    endcase
    lines = N_W'($urandom_range(MAX_LINES, 1));
    cons  = ptr_of(c, ring);
    prod  = ptr_of((c + f) % (2 * ring), ring);

    // Consumer write candidates: in order, just past the producer, or off the ring
    pick  = $urandom_range(5);
    case (pick)
      0: v = c;
      1: v = (c + f) % (2 * ring);
      2: v = (c + f + 1 + longint'($urandom_range(MAX_LINES))) % (2 * ring);
      3: v = (c + longint'({$urandom(), $urandom()} % (f + 1))) % (2 * ring);
      default: v = longint'({$urandom(), $urandom()} % (2 * ring));
    endcase
    value = ptr_of(v, ring);
    if ($urandom_range(9) == 0) begin
      value[OFF_W-1:0] = OFF_W'(ring + longint'($urandom_range(1000)));
    end
    if ($urandom_range(19) == 0) begin
      value[OFF_W-1:0] = '1;
    end
    check_case("random");
  endtask

  // Every fill and length on the smallest ring, around the wrap point
  task automatic edge_cases();
    longint ring;
    size  = SIZE_W'(1);
    shift = 3'd0;
    ring  = longint'(1) << UNIT_W;
    for (longint c = ring - 70; c < ring + 70; c += 23) begin
      for (longint f = 0; f <= ring; f += (f < 80 || f > ring - 80) ? 1 : 997) begin
        for (int n = 1; n <= MAX_LINES; n += 21) begin
          lines = N_W'(n);
          cons  = ptr_of(c % (2 * ring), ring);
          prod  = ptr_of((c + f) % (2 * ring), ring);
          value = ptr_of((c + f / 2) % (2 * ring), ring);
          check_case("edge");
        end
      end
    end
  endtask

  initial begin
    errors    = 0;
    p_legal   = 0;
    p_segment = 0;
    {p_size, p_shift, p_cons, p_prod, p_lines, p_value} = '0;
    edge_cases();
    for (int unsigned i = 0; i < CASES; i++) begin
      random_case();
    end
    prove_cycles();
    $display("proof wrapper: %0d legal cycles, %0d of them in a segment", p_legal, p_segment);
    if (p_segment < PROVE_CYCLES / 2) begin
      errors++;
      $error("proof wrapper: too few legal segment cycles");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
