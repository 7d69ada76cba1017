// ============================================================================
// tb_misc.sv : credit counter and window decode testbench
// ============================================================================

module tb_misc;

  import hly_pkg::*;

  localparam int unsigned CREDITS = 5;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned DECODES = 50000;
  localparam int unsigned WATCHDOG = 200000;

  logic                                   clk;
  logic                                   rst_n;
  int                                     errors;

  logic                                   take;
  logic                                   give;
  logic                                   avail;
  logic           [$clog2(CREDITS+1)-1:0] count;

  hly_win_table_t                         table_value;
  pa_t                                    pa;
  hly_decode_t                            dec;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  hly_credit #(
      .MAX(CREDITS)
  ) u_credit (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_take (take),
      .i_give (give),
      .o_avail(avail),
      .o_count(count)
  );

  hly_win_decode u_decode (
      .i_table(table_value),
      .i_pa   (pa),
      .o_dec  (dec)
  );

  // ==========================================================================
  // Credit counter
  // ==========================================================================

  task automatic run_credit();
    int model;
    int takes;
    int gives;
    int empties;
    model   = CREDITS;
    takes   = 0;
    gives   = 0;
    empties = 0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      take = (model > 0) && ($urandom_range(99) < ((cycle / 1000) % 2 ? 70 : 30));
      give = (model < CREDITS || take) && ($urandom_range(99) < 50);
      #1;
      if (int'(count) != model || avail != (model > 0)) begin
        $error("credit: count %0d avail %0b, model %0d", count, avail, model);
        errors++;
      end
      @(posedge clk);
      model += int'(give) - int'(take);
      takes += int'(take);
      gives += int'(give);
      empties += int'(model == 0);
      #1;
    end
    take = 1'b0;
    give = 1'b0;
    if (takes < CYCLES / 8 || empties == 0) begin
      $error("credit: %0d takes, %0d gives, %0d cycles empty", takes, gives, empties);
      errors++;
    end
    $display("credit: %0d takes, %0d gives, %0d cycles empty", takes, gives, empties);
  endtask

  // ==========================================================================
  // Window decode
  // ==========================================================================

  // Small windows around a few MiB values, so that ranges overlap often
  function automatic mb_t near_mb(int unsigned center);
    return mb_t'(center + $urandom_range(6) - 3);
  endfunction

  task automatic random_table();
    int unsigned centers[3];
    centers = '{$urandom_range(8, 100), $urandom_range(20'hFFF00, 20'hFFFF8), $urandom};
    for (int w = 0; w < WINDOWS; w++) begin
      int unsigned center;
      center                   = centers[$urandom_range(2)];
      table_value[w]           = '0;
      table_value[w].en        = ($urandom_range(99) < 70);
      table_value[w].cacheable = $urandom_range(1);
      table_value[w].mode      = hly_mode_e'($urandom_range(2));
      table_value[w].iso       = $urandom_range(1);
      table_value[w].part      = part_t'($urandom);
      table_value[w].ring      = ring_t'($urandom);
      table_value[w].nt        = $urandom_range(1);
      table_value[w].discard   = $urandom_range(1);
      table_value[w].base      = near_mb(center);
      table_value[w].limit     = table_value[w].base + mb_t'($urandom_range(0, 4));
      case ($urandom_range(
          3
      ))
        0:       table_value[w].remap = mb_t'($urandom_range(3));
        1:       table_value[w].remap = mb_t'(20'hFFFFF - $urandom_range(3));
        default: table_value[w].remap = mb_t'($urandom);
      endcase
      if ($urandom_range(9) == 0) begin
        table_value[w].limit = table_value[w].base - mb_t'(1);
      end
    end
  endtask

  task automatic run_decode();
    int unsigned hits;
    int unsigned misses;
    int unsigned wraps;
    hits   = 0;
    misses = 0;
    wraps  = 0;
    for (int iteration = 0; iteration < DECODES; iteration++) begin
      int            expected_idx;
      longint        translated;
      logic   [19:0] pa_mb;
      if (iteration % 50 == 0) begin
        random_table();
      end
      pa[19:0] = 20'($urandom);
      pa_mb    = table_value[$urandom_range(WINDOWS - 1)].base + mb_t'($urandom_range(6) - 3);
      if ($urandom_range(19) == 0) begin
        pa_mb = mb_t'($urandom);
      end
      pa[39:20] = pa_mb;
      #1;

      // Reference: first enabled window whose range holds the address
      expected_idx = -1;
      for (int w = 0; w < WINDOWS; w++) begin
        if (expected_idx < 0 && table_value[w].en && int'(table_value[w].base) <= int'(pa_mb)
            && int'(pa_mb) <= int'(table_value[w].limit)) begin
          expected_idx = w;
        end
      end
      if (expected_idx < 0) begin
        misses++;
        if (dec.hit !== 1'b0) begin
          $error("decode: hit for %h with no window", pa);
          errors++;
        end
      end else begin
        hits++;
        translated = longint'(pa_mb) - longint'(table_value[expected_idx].base)
                   + longint'(table_value[expected_idx].remap);
        if (translated < 0 || translated >= (1 << MB_W)) begin
          wraps++;
        end
        translated = translated & ((1 << MB_W) - 1);
        if (dec.hit !== 1'b1 || int'(dec.idx) != expected_idx
            || dec.win !== table_value[expected_idx]
            || dec.pa !== {mb_t'(translated), pa[19:0]}) begin
          $error("decode: %h gave hit %0b idx %0d pa %h, expected idx %0d pa %h", pa, dec.hit,
                 dec.idx, dec.pa, expected_idx, {mb_t'(translated), pa[19:0]});
          errors++;
        end
      end
    end
    if (hits < DECODES / 4 || misses < DECODES / 20 || wraps == 0) begin
      $error("decode: %0d hits, %0d misses, %0d wraps", hits, misses, wraps);
      errors++;
    end
    $display("decode: %0d hits, %0d misses, %0d translations wrapped", hits, misses, wraps);
  endtask

  initial begin
    errors = 0;
    take   = 1'b0;
    give   = 1'b0;
    rst_n  = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    run_credit();
    run_decode();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

endmodule
