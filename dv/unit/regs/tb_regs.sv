// ============================================================================
// tb_regs.sv : register block testbench against the register map
// ============================================================================

module tb_regs;

  import hly_pkg::*;
  import hly_regs_pkg::*;

  localparam int unsigned N_ERR = 4;
  localparam int unsigned PORTS = STASH_PORTS;
  localparam int unsigned WATCHDOG = 200000;

  // Expected map values, typed in from the specification
  localparam logic [31:0] EXP_ID = 32'h484C_5901;
  localparam logic [31:0] EXP_CONFIG = 32'h0000_1063;
  localparam logic [31:0] EXP_INT_BITS = 32'h007F_0FFF;
  localparam logic [31:0] EXP_WIN_CTRL_BITS = 32'h0000_1FFF;
  localparam int unsigned SRC_REGS = 5;
  localparam int unsigned CAUSE_CONS_REFUSED = 10;
  localparam int unsigned CAUSE_ECC_CORR = 5;

  logic                                                     clk;
  logic                                                     rst_n;
  int                                                       errors;
  string                                                    test_name;

  logic                                                     psel;
  logic                                                     penable;
  logic                                                     pwrite;
  logic            [        15:0]                           paddr;
  logic            [        31:0]                           pwdata;
  logic            [         3:0]                           pstrb;
  logic                                                     pready;
  logic            [        31:0]                           prdata;
  logic                                                     pslverr;

  hly_win_table_t                                           win_active;
  hly_win_table_t                                           win_shadow;
  hly_shadow_t                                              shadow_ranges;
  logic            [ WINDOWS-1:0]                           win_changed;
  logic                                                     commit_pending;
  logic            [ WINDOWS-1:0]                           win_busy;
  hly_cfg_t                                                 cfg;
  logic            [   N_ERR-1:0]                           err_valid;
  hly_err_t        [   N_ERR-1:0]                           err;
  logic                                                     init_done;
  hly_ring_cfg_t   [   RINGS-1:0]                           ring;
  hly_ring_ptr_t   [   RINGS-1:0]                           ring_prod;
  logic            [   RINGS-1:0]                           ring_cons_set;
  hly_ring_ptr_t   [   RINGS-1:0]                           ring_cons;
  logic            [   RINGS-1:0][COUNT_W-1:0]              ring_loss;
  logic            [   RINGS-1:0]                           ring_inflight;
  hly_rec_ring_t   [   PORTS-1:0]                           rec;
  hly_ring_ptr_t   [   PORTS-1:0]                           rec_prod;
  hly_chan_cfg_t   [CHANNELS-1:0]                           chan;
  logic            [CHANNELS-1:0][  SEQ_W-1:0]              ch_expect;
  logic            [CHANNELS-1:0][CLASSES-1:0][COUNT_W-1:0] ch_class;
  hly_maint_cmd_t                                           maint;
  logic                                                     maint_busy;
  logic                                                     maint_done;
  logic            [        31:0]                           maint_kept;
  logic                                                     cc_valid;
  la_t                                                      cc_first;
  la_t                                                      cc_last;
  logic                                                     cc_ready;
  logic                                                     cc_done;
  la_t                                                      cc_seen         [       $];
  int                                                       cc_wait;
  int                                                       cc_done_count;
  logic                                                     evt_snapshot;
  hly_part_count_t [   PARTS-1:0]                           part_count;
  hly_mem_count_t  [   PARTS-1:0][MEM_PORTS-1:0]            mem_count;
  logic                                                     irq;

  // Trigger capture
  hly_cap_cfg_t    [   RINGS-1:0]                           cap;
  logic            [   RINGS-1:0]                           cap_trigger;
  seg_mask_t       [   RINGS-1:0]                           cap_free;
  hly_cap_status_t [   RINGS-1:0]                           cap_status;
  logic            [   RINGS-1:0]                           cap_lock;
  logic            [   RINGS-1:0]                           cap_miss;
  logic            [   RINGS-1:0][CAP_MISSED_W-1:0]         cap_missed;

  // Pulses seen since the last look
  int                                                       snapshot_pulses;
  int                                                       maint_starts;
  int                                                       resync_pulses   [CHANNELS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  hly_regs #(
      .SLICES(8),
      .SETS  (64),
      .N_ERR (N_ERR)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_apb_psel      (psel),
      .i_apb_penable   (penable),
      .i_apb_pwrite    (pwrite),
      .i_apb_paddr     (paddr[15:2]),
      .i_apb_pwdata    (pwdata),
      .i_apb_pstrb     (pstrb),
      .o_apb_pready    (pready),
      .o_apb_prdata    (prdata),
      .o_apb_pslverr   (pslverr),
      .o_win_active    (win_active),
      .o_win_shadow    (shadow_ranges),
      .o_win_changed   (win_changed),
      .o_commit_pending(commit_pending),
      .i_win_busy      (win_busy),
      .o_cfg           (cfg),
      .i_err_valid     (err_valid),
      .i_err           (err),
      .i_init_done     (init_done),
      .o_ring          (ring),
      .i_ring_prod     (ring_prod),
      .i_ring_cons_set (ring_cons_set),
      .i_ring_cons     (ring_cons),
      .i_ring_loss     (ring_loss),
      .i_ring_inflight (ring_inflight),
      .o_rec           (rec),
      .i_rec_prod      (rec_prod),
      .o_cap           (cap),
      .o_cap_trigger   (cap_trigger),
      .o_cap_free      (cap_free),
      .i_cap_status    (cap_status),
      .i_cap_lock      (cap_lock),
      .o_cap_miss      (cap_miss),
      .i_cap_missed    (cap_missed),
      .o_chan          (chan),
      .i_ch_expect     (ch_expect),
      .i_ch_class      (ch_class),
      .o_maint         (maint),
      .i_maint_busy    (maint_busy),
      .i_maint_done    (maint_done),
      .i_maint_kept    (maint_kept),
      .o_cc_valid      (cc_valid),
      .o_cc_first      (cc_first),
      .o_cc_last       (cc_last),
      .i_cc_ready      (cc_ready),
      .i_cc_done       (cc_done),
      .o_evt_snapshot  (evt_snapshot),
      .i_part_count    (part_count),
      .i_mem_count     (mem_count),
      .o_irq           (irq)
  );

  // The event unit holds the missed-trigger counters. Its other counters are
  // left idle.
  hly_events #(
      .SLICES(8)
  ) u_events (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_evt       ('0),
      .i_bw_evt    ('0),
      .i_snapshot  (1'b0),
      .o_part_count(),
      .o_mem_count (),
      .i_cap_miss  (cap_miss),
      .o_cap_missed(cap_missed)
  );

  // The unit sends the shadow table's ranges only, and the other fields of
  // each window are taken from its shadow register
  always_comb begin
    win_shadow = u_dut.shadow_r;
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      win_shadow[w].en    = shadow_ranges[w].en;
      win_shadow[w].base  = shadow_ranges[w].base;
      win_shadow[w].limit = shadow_ranges[w].limit;
    end
  end

  // Maintenance engine stand-in for the commit's clean-invalidate: it takes
  // a range after a random wait, keeps it, and reports it done a few cycles on
  always @(posedge clk) begin
    if (!rst_n) begin
      cc_ready <= 1'b0;
      cc_done  <= 1'b0;
      cc_wait = 0;
    end else begin
      cc_done <= 1'b0;
      if (cc_valid && cc_ready) begin
        cc_seen.push_back(cc_first);
        cc_seen.push_back(cc_last);
        cc_wait = 3 + $urandom_range(5);
      end else if (cc_wait > 0) begin
        cc_wait--;
        if (cc_wait == 0) begin
          cc_done <= 1'b1;
          cc_done_count++;
        end
      end
      cc_ready <= (cc_wait == 0) && !(cc_valid && cc_ready) && ($urandom_range(1) == 1);
    end
  end

  // Ranges a commit must clean, in window order, from the shadow table
  function automatic void expected_cleans(input logic [WINDOWS-1:0] changed, output la_t ranges[$]);
    logic [19:0] top;
    ranges.delete();
    for (int w = 0; w < WINDOWS; w++) begin
      if (!changed[w] || !win_shadow[w].en || win_shadow[w].cacheable) continue;
      if (win_shadow[w].limit < win_shadow[w].base) continue;
      top = win_shadow[w].remap + (win_shadow[w].limit - win_shadow[w].base);
      ranges.push_back({win_shadow[w].remap, 14'h0000});
      ranges.push_back({top, 14'h3FFF});
    end
  endfunction

  task automatic check_cleans(input la_t ranges[$], input string what);
    check(cc_seen.size() == ranges.size(), $sformatf(
          "%s: %0d clean ranges, %0d expected", what, cc_seen.size() / 2, ranges.size() / 2));
    for (int idx = 0; idx < ranges.size() && idx < cc_seen.size(); idx++) begin
      check(cc_seen[idx] == ranges[idx], $sformatf(
            "%s: range bound %0d is %h, %h expected", what, idx, cc_seen[idx], ranges[idx]));
    end
    cc_seen.delete();
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      snapshot_pulses <= snapshot_pulses + int'(evt_snapshot);
      maint_starts    <= maint_starts + int'(maint.start);
      for (int ch = 0; ch < CHANNELS; ch++) begin
        resync_pulses[ch] <= resync_pulses[ch] + int'(chan[ch].resync);
      end
    end
  end

  // ==========================================================================
  // APB manager
  // ==========================================================================

  // One setup cycle, then access cycles until PREADY. The block answers in the
  // second access cycle, and a slower answer is an error.
  localparam int unsigned APB_WAITS = 1;

  task automatic apb(input logic write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    int unsigned waits;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strb : 4'h0;
    @(posedge clk);
    #1;
    penable = 1'b1;
    waits   = 0;
    #7;
    while (pready !== 1'b1 && waits <= APB_WAITS) begin
      @(posedge clk);
      #8;
      waits++;
    end
    if (pready !== 1'b1 || waits != APB_WAITS) begin
      $error("APB %h: PREADY after %0d wait states, %0d expected", addr, waits, APB_WAITS);
      errors++;
    end
    rdata  = prdata;
    slverr = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input logic expect_err = 1'b0,
                    input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic        slverr;
    apb(1'b1, addr, data, strb, rdata, slverr);
    if (slverr !== expect_err) begin
      $error("write %h = %h: PSLVERR %b, expected %b", addr, data, slverr, expect_err);
      errors++;
    end
  endtask

  task automatic rd(input logic [15:0] addr, input logic [31:0] expected,
                    input logic expect_err = 1'b0);
    logic [31:0] rdata;
    logic        slverr;
    apb(1'b0, addr, '0, '0, rdata, slverr);
    if (slverr !== expect_err) begin
      $error("read %h: PSLVERR %b, expected %b", addr, slverr, expect_err);
      errors++;
    end else if (!expect_err && rdata !== expected) begin
      $error("read %h: %h, expected %h", addr, rdata, expected);
      errors++;
    end
  endtask

  function automatic logic [31:0] rand32();
    return $urandom;
  endfunction

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  task automatic check(input logic condition, input string what);
    if (!condition) begin
      $error("%s", what);
      errors++;
    end
  endtask

  // ==========================================================================
  // Sections
  // ==========================================================================

  task automatic test_reset_values();
    rd(16'h000, EXP_ID);
    rd(16'h004, EXP_CONFIG);
    rd(16'h008, 32'h1);
    rd(16'h00C, 32'h0);
    rd(16'h010, 32'd64);
    rd(16'h014, 32'd8);
    rd(16'h018, 32'd0);
    rd(16'h020, 32'd0);
    rd(16'h024, 32'd0);
    rd(16'h030, 32'd0);
    rd(16'h034, 32'd0);
    rd(16'h038, 32'd0);
    rd(16'h03C, 32'd0);
    for (int p = 0; p < PARTS; p++) begin
      rd(16'h040 + 16'(4 * p), 32'hFFFF);
      rd(16'h0C0 + 16'(4 * p), 32'h0);
    end
    for (int w = 0; w < WINDOWS; w++) begin
      for (int word = 0; word < 4; word++) begin
        rd(16'h100 + 16'(16 * w + 4 * word), 32'd0);
        rd(16'h200 + 16'(16 * w + 4 * word), 32'd0);
      end
    end
    for (int r = 0; r < RINGS; r++) begin
      rd(16'h300 + 16'(32 * r), 32'd1);
      rd(16'h304 + 16'(32 * r), 32'd0);
      rd(16'h308 + 16'(32 * r), 32'd0);
      rd(16'h30C + 16'(32 * r), 32'd0);
      rd(16'h310 + 16'(32 * r), 32'd0);
      rd(16'h314 + 16'(32 * r), 32'd0);
      rd(16'h400 + 16'(32 * r), 32'd0);
      rd(16'h408 + 16'(32 * r), 32'd1);
      rd(16'h410 + 16'(32 * r), 32'd0);
      rd(16'h414 + 16'(32 * r), 32'd0);
    end
    for (int p = 0; p < PORTS; p++) begin
      rd(16'h500 + 16'(32 * p), 32'd0);
      rd(16'h508 + 16'(32 * p), 32'd1);
      rd(16'h510 + 16'(32 * p), 32'd0);
    end
    for (int ch = 0; ch < CHANNELS; ch++) begin
      rd(16'h600 + 16'(16 * ch), 32'd0);
      rd(16'h604 + 16'(16 * ch), 32'd0);
    end
    for (int word = 0; word < 5; word++) begin
      rd(16'h700 + 16'(4 * word), 32'd0);
    end
    rd(16'h800, 32'd0);
    check(cfg.age_limit == 8'd64 && cfg.coalesce_wait == 8'd8 && cfg.scrub_interval == '0,
          "settings outputs after reset");
    check(irq == 1'b0 && commit_pending == 1'b0, "irq or pending after reset");
  endtask

  // A reset of one edge while a commit waits on a busy window clears the
  // active table, the commit and the missed-trigger counts
  task automatic test_short_reset();
    int cycles;

    // Window 0 active, then window 1 changed and held by its busy bit
    wr(16'h100, 32'h3);
    wr(16'h104, 32'h40);
    wr(16'h108, 32'h4F);
    wr(16'h00C, 32'd1);
    cycles = 0;
    while (commit_pending && cycles < 40) begin
      idle(1);
      cycles++;
    end
    check(!commit_pending && win_active[0].en && win_active[0].base == 20'h40,
          "window 0 active before the short reset");
    wr(16'h110, 32'h3);
    win_busy[1] = 1'b1;
    wr(16'h00C, 32'd1);
    check(commit_pending && win_changed == 16'h0002, "commit waits on window 1");

    // Refused trigger of ring 0, which is disabled
    wr(cap_addr(0, 2), 32'd1, 1'b1);
    rd(cap_addr(0, 5), 32'd1);

    rst_n = 1'b0;
    idle(1);
    rst_n    = 1'b1;
    win_busy = '0;
    check(!commit_pending && win_active == '0 && win_changed == '0,
          "commit state after the short reset");
    test_reset_values();
  endtask

  task automatic test_unmapped();
    logic [15:0] holes[] = '{
        16'h01C,
        16'h028,
        16'h02C,
        16'h060,
        16'h0FC,
        16'h318,
        16'h31C,
        16'h338,
        16'h3F8,
        16'h3FC,
        16'h518,
        16'h538,
        16'h540,
        16'h5FC,
        16'h60C,
        16'h6FC,
        16'h71C,
        16'h7FC,
        16'h804,
        16'h918,
        16'h91C,
        16'hA28,
        16'hA3C,
        16'hBFC,
        16'h0E0,
        16'hC10,
        16'hC3C,
        16'hDDC,
        16'hE28,
        16'hE3C,
        16'hFE8,
        16'hFFC,
        16'h1000,
        16'hFFFC
    };
    foreach (holes[idx]) begin
      rd(holes[idx], '0, 1'b1);
      wr(holes[idx], rand32(), 1'b1);
    end
    // Byte address bits 1:0 are ignored
    rd(16'h003, EXP_ID);
  endtask

  task automatic test_read_only();
    logic [15:0] ro[] = '{
        16'h000,
        16'h004,
        16'h008,
        16'h030,
        16'h034,
        16'h038,
        16'h200,
        16'h2F4,
        16'h310,
        16'h314,
        16'h3F0,
        16'h3F4,
        16'h40C,
        16'h418,
        16'h41C,
        16'h50C,
        16'h52C,
        16'h608,
        16'h714,
        16'h718,
        16'h900,
        16'h9F4,
        16'hA00,
        16'hBE4,
        16'hE00,
        16'hFE4,
        16'hC00,
        16'hDCC
    };
    foreach (ro[idx]) begin
      wr(ro[idx], 32'hFFFF_FFFF, 1'b1);
    end
    rd(16'h000, EXP_ID);
    rd(16'h200, 32'd0);
  endtask

  task automatic test_settings();
    logic [31:0] value;
    value = rand32();
    wr(16'h010, value);
    rd(16'h010, value & 32'hFF);
    wr(16'h014, value);
    rd(16'h014, value & 32'hFF);
    wr(16'h018, value);
    rd(16'h018, value & 32'hFF_FFFF);
    idle(1);
    check(
        cfg.age_limit == value[7:0] && cfg.coalesce_wait == value[7:0]
          && cfg.scrub_interval == value[23:0],
        "settings outputs follow writes");

    // A low strobe keeps its byte
    wr(16'h018, 32'h00AB_CDEF, 1'b0, 4'b0010);
    rd(16'h018, {8'd0, value[23:16], 8'hCD, value[7:0]});

    for (int p = 0; p < PARTS; p++) begin
      wr(16'h040 + 16'(4 * p), 32'hABCD_0000 | 32'(p * 16'h1111));
    end
    for (int p = 0; p < PARTS; p++) begin
      rd(16'h040 + 16'(4 * p), 32'(p * 16'h1111));
      check(cfg.part_mask[p] == 16'(p * 16'h1111), "partition mask output");
    end
    wr(16'h010, 32'd64);
  endtask

  task automatic test_windows_and_commit();
    hly_win_t        expected[WINDOWS];
    logic     [31:0] ctrl;
    int              cycles;
    la_t             ranges  [      $];
    int              dones;

    // Shadow writes leave the active table alone
    for (int w = 0; w < WINDOWS; w++) begin
      ctrl = rand32() & EXP_WIN_CTRL_BITS;
      if (ctrl[3:2] == 2'd3) begin
        ctrl[3:2] = 2'd1;
      end
      wr(16'h100 + 16'(16 * w), ctrl | 32'hFFFF_E000);
      wr(16'h104 + 16'(16 * w), 32'(w * 16));
      wr(16'h108 + 16'(16 * w), 32'(w * 16 + 15));
      wr(16'h10C + 16'(16 * w), 32'hFFF0_0000 | 32'(w * 4096));
      rd(16'h100 + 16'(16 * w), ctrl);
      rd(16'h104 + 16'(16 * w), 32'(w * 16));
      rd(16'h108 + 16'(16 * w), 32'(w * 16 + 15));
      rd(16'h10C + 16'(16 * w), 32'(w * 4096));
      rd(16'h200 + 16'(16 * w), 32'd0);
    end

    // MODE 3 is refused and changes nothing
    wr(16'h100, 32'h0000_000D, 1'b1);
    rd(16'h100,
       win_shadow[0].en | 32'(win_shadow[0].cacheable) << 1
       | 32'(win_shadow[0].mode) << 2 | 32'(win_shadow[0].iso) << 4
       | 32'(win_shadow[0].part) << 5 | 32'(win_shadow[0].ring) << 8
       | 32'(win_shadow[0].nt) << 11 | 32'(win_shadow[0].discard) << 12);

    // Commit while window 3 is busy. Its busy bit rises in the third cycle after
    // the COMMIT write, the latest the design allows for a source that took a
    // transaction in the write cycle.
    win_busy = '0;
    cc_seen.delete();
    expected_cleans('1, ranges);
    dones = cc_done_count;
    fork
      begin
        wr(16'h00C, 32'd1);
      end
      begin
        @(posedge clk iff (psel && penable && pwrite && paddr == 16'h00C));
        repeat (2) @(posedge clk);
        #1;
        win_busy[3] = 1'b1;
      end
    join
    check(commit_pending && win_changed == 16'hFFFF, "commit pending with every window changed");
    rd(16'h008, 32'h3);
    wr(16'h104, 32'd5, 1'b1);
    wr(16'h00C, 32'd1, 1'b1);
    idle(20);
    check(commit_pending && win_active[3] == '0, "commit waits for the busy window");
    check(cc_seen.size() == 0, "clean before the drain");
    win_busy[3] = 1'b0;
    cycles = 0;
    while (commit_pending && cycles < 20 * WINDOWS) begin
      idle(1);
      cycles++;
      check(!commit_pending || win_active[0] == '0, "active table moves before the cleans end");
    end
    check(!commit_pending && win_changed == '0, "commit completes when the window drains");
    check_cleans(ranges, "commit of every window");
    check(cc_done_count - dones == ranges.size() / 2, "swap before every clean is done");
    check(win_active == win_shadow, "active table takes the shadow");
    rd(16'h200 + 16'(16 * 7), win_word_of(win_shadow[7], 0));
    rd(16'h20C + 16'(16 * 7), 32'(7 * 4096));
    rd(16'h020, 32'h0001_0000);
    wr(16'h020, 32'h0001_0000);
    rd(16'h020, 32'h0);

    // A busy window that did not change never holds the commit
    wr(16'h104 + 16'(16 * 9), 32'h12345);
    win_busy = ~16'h0200;
    expected_cleans(16'h0200, ranges);
    wr(16'h00C, 32'd1);
    check(win_changed == 16'h0200, "changed mask holds only window 9");
    cycles = 0;
    while (commit_pending && cycles < 40) begin
      idle(1);
      cycles++;
    end
    check(!commit_pending && win_active[9].base == 20'h12345, "commit of one idle window");
    check_cleans(ranges, "commit of window 9");
    win_busy = '0;

    // A non-cacheable window whose new range wraps through the top of the
    // address space, and one whose limit lies below its base
    wr(16'h100 + 16'(16 * 5), 32'h1);
    wr(16'h104 + 16'(16 * 5), 32'h100);
    wr(16'h108 + 16'(16 * 5), 32'h10F);
    wr(16'h10C + 16'(16 * 5), 32'hFFFF8);
    wr(16'h100 + 16'(16 * 6), 32'h1);
    wr(16'h104 + 16'(16 * 6), 32'h200);
    wr(16'h108 + 16'(16 * 6), 32'h1FF);
    ranges = '{{20'hFFFF8, 14'h0000}, {20'h00007, 14'h3FFF}};
    wr(16'h00C, 32'd1);
    cycles = 0;
    while (commit_pending && cycles < 40) begin
      idle(1);
      cycles++;
    end
    check(!commit_pending && win_active[5].remap == 20'hFFFF8, "commit of a wrapping window");
    check_cleans(ranges, "commit of windows 5 and 6");

    // No changed window completes in a few cycles
    wr(16'h00C, 32'd1);
    cycles = 0;
    while (commit_pending && cycles < 10) begin
      idle(1);
      cycles++;
    end
    check(!commit_pending && cycles <= 4, "empty commit completes in a few cycles");

    // COMMIT with bit 0 clear does nothing
    wr(16'h104, 32'd99);
    wr(16'h00C, 32'd0);
    idle(5);
    check(!commit_pending && win_active[0].base != 20'd99, "COMMIT write of 0 is ignored");
    wr(16'h020, 32'hFFFF_FFFF);
  endtask

  function automatic logic [31:0] win_word_of(hly_win_t win, int word);
    case (word)
      0: begin
        return 32'(win.en) | 32'(win.cacheable) << 1 | 32'(win.mode) << 2 | 32'(win.iso) << 4
            | 32'(win.part) << 5 | 32'(win.ring) << 8 | 32'(win.nt) << 11 | 32'(win.discard) << 12;
      end
      1: return 32'(win.base);
      2: return 32'(win.limit);
      default: return 32'(win.remap);
    endcase
  endfunction

  task automatic raise_errors(input logic [N_ERR-1:0] valid, input hly_err_t entries[N_ERR]);
    @(posedge clk);
    #1;
    err_valid = valid;
    for (int idx = 0; idx < N_ERR; idx++) begin
      err[idx] = entries[idx];
    end
    @(posedge clk);
    #1;
    err_valid = '0;
    idle(3);
  endtask

  task automatic test_error_log();
    hly_err_t entries[N_ERR];
    for (int idx = 0; idx < N_ERR; idx++) begin
      entries[idx] = '{
          cause: hly_err_cause_e'(idx + 1),
          src: 4'(8 + idx),
          addr: pa_t'({8'hA0 + 8'(idx), 32'h1234_5600})
      };
    end
    wr(16'h024, 32'hFFFF_FFFF);
    rd(16'h024, EXP_INT_BITS);

    // A corrected error sets its cause and is not logged
    entries[0].cause = ERR_ECC_CORR;
    raise_errors(4'b0001, entries);
    rd(16'h030, 32'd0);
    rd(16'h03C, 32'd0);
    rd(16'h020, 32'(1) << CAUSE_ECC_CORR);
    check(irq, "irq follows an enabled cause");

    // Two at once: the lower index is logged, both counted
    entries[1].cause = ERR_MEM_RD;
    entries[3].cause = ERR_TAG_UNCORR;
    raise_errors(4'b1010, entries);
    rd(16'h030, 32'h8000_0000 | 32'(entries[1].src) << 8 | 32'(ERR_MEM_RD));
    rd(16'h034, 32'h1234_5600);
    rd(16'h038, 32'hA1);
    rd(16'h03C, 32'h8000_0002);
    rd(16'h020, 32'(1) << CAUSE_ECC_CORR | 32'(1) << 3 | 32'(1) << 7);

    // Later errors only count
    entries[2].cause = ERR_DECERR;
    raise_errors(4'b0100, entries);
    rd(16'h030, 32'h8000_0000 | 32'(entries[1].src) << 8 | 32'(ERR_MEM_RD));
    rd(16'h03C, 32'h8000_0003);

    // Any write clears the log
    wr(16'h03C, 32'd0);
    rd(16'h030, 32'd0);
    rd(16'h03C, 32'd0);
    entries[2].cause = ERR_BURST;
    raise_errors(4'b0100, entries);
    rd(16'h030, 32'h8000_0000 | 32'(entries[2].src) << 8 | 32'(ERR_BURST));
    rd(16'h03C, 32'h0000_0001);

    // Causes clear by writing 1, and irq drops
    wr(16'h020, 32'hFFFF_FFFF);
    idle(2);
    rd(16'h020, 32'd0);
    check(!irq, "irq drops after the causes clear");
    wr(16'h03C, 32'd0);
    wr(16'h024, 32'd0);
  endtask

  task automatic test_rings();
    int r;
    r = 2;

    // Settings while disabled, watermark above any fill
    wr(16'h404 + 16'(32 * r), 32'h0004_0000 | 32'hFFF0_0000);
    wr(16'h408 + 16'(32 * r), 32'd2);
    wr(16'h414 + 16'(32 * r), 32'hFFFF_FFFF);
    rd(16'h414 + 16'(32 * r), 32'h00FF_FFFF);
    wr(16'h400 + 16'(32 * r), 32'h0000_A503);
    rd(16'h400 + 16'(32 * r), 32'h0000_A503);
    rd(16'h404 + 16'(32 * r), 32'h0004_0000);
    idle(1);
    check(
        ring[r].en && ring[r].policy == POLICY_OVERWRITE && ring[r].channel_map == 8'hA5
          && cfg.ring_overwrite == 8'(1 << r),
        "ring outputs");

    // Enabled: only the consumer pointer, the watermark and clearing EN are taken
    wr(16'h404 + 16'(32 * r), 32'd7, 1'b1);
    wr(16'h408 + 16'(32 * r), 32'd7, 1'b1);
    wr(16'h400 + 16'(32 * r), 32'h0000_A505, 1'b1);
    wr(16'h400 + 16'(32 * r), 32'h0000_A403, 1'b1);
    rd(16'h404 + 16'(32 * r), 32'h0004_0000);

    // Consumer pointer order in a ring of 32768 lines, producer not wrapped
    ring_prod[r] = '{wrap: 1'b0, off: 24'd32000};
    idle(1);
    rd(16'h40C + 16'(32 * r), 32'd32000);
    wr(16'h410 + 16'(32 * r), 32'd40000, 1'b1);
    wr(16'h410 + 16'(32 * r), 32'h8000_0000, 1'b1);
    wr(16'h410 + 16'(32 * r), 32'd31000);
    wr(16'h410 + 16'(32 * r), 32'd100, 1'b1);
    wr(16'h410 + 16'(32 * r), 32'd32000);
    rd(16'h410 + 16'(32 * r), 32'd32000);

    // Producer wrapped
    ring_prod[r] = '{wrap: 1'b1, off: 24'd10};
    idle(1);
    rd(16'h40C + 16'(32 * r), 32'h8000_000A);
    wr(16'h410 + 16'(32 * r), 32'h8000_000B, 1'b1);
    wr(16'h410 + 16'(32 * r), 32'd32770, 1'b1);
    wr(16'h410 + 16'(32 * r), 32'd32767);
    rd(16'h410 + 16'(32 * r), 32'd32767);
    wr(16'h410 + 16'(32 * r), 32'h8000_0003);
    wr(16'h410 + 16'(32 * r), 32'h8000_000A);
    rd(16'h410 + 16'(32 * r), 32'h8000_000A);
    wr(16'h410 + 16'(32 * r), 32'h8000_0009, 1'b1);
    idle(3);
    rd(16'h030, 32'h8000_0000 | 32'(SRC_REGS) << 8 | 32'(CAUSE_CONS_REFUSED));
    rd(16'h03C, 32'h8000_0006);
    rd(16'h020, 32'(1) << CAUSE_CONS_REFUSED);
    wr(16'h03C, 32'd0);
    wr(16'h020, 32'hFFFF_FFFF);

    // Watermark: fill 0 is below 200, then 300 lines reach it
    wr(16'h414 + 16'(32 * r), 32'd200);
    idle(4);
    rd(16'h020, 32'd0);
    ring_prod[r] = '{wrap: 1'b1, off: 24'd310};
    idle(4);
    rd(16'h020, 32'(1) << INT_RING_WMARK);
    ring_prod[r] = '{wrap: 1'b1, off: 24'd10};
    idle(4);
    wr(16'h020, 32'hFFFF_FFFF);
    rd(16'h020, 32'd0);

    // The ring manager moves the consumer pointer
    @(posedge clk);
    #1;
    ring_cons_set[r] = 1'b1;
    ring_cons[r]     = '{wrap: 1'b1, off: 24'd5};
    @(posedge clk);
    #1;
    ring_cons_set[r] = 1'b0;
    rd(16'h410 + 16'(32 * r), 32'h8000_0005);

    // Clearing EN alone is taken, then enabling zeroes the consumer pointer
    wr(16'h400 + 16'(32 * r), 32'h0000_A502);
    rd(16'h400 + 16'(32 * r), 32'h0000_A502);
    wr(16'h404 + 16'(32 * r), 32'd7);
    ring_prod[r] = '0;
    wr(16'h400 + 16'(32 * r), 32'h0000_0001);
    rd(16'h410 + 16'(32 * r), 32'd0);
    wr(16'h400 + 16'(32 * r), 32'h0000_0000);

    // Record ring follows the same rules
    wr(16'h504, 32'h0000_0300);
    wr(16'h508, 32'd1);
    wr(16'h500, 32'h0000_00A1);
    rd(16'h500, 32'h0000_00A1);
    wr(16'h504, 32'h0000_0301, 1'b1);
    wr(16'h500, 32'h0000_0081, 1'b1);
    rec_prod[0] = '{wrap: 1'b0, off: 24'd4};
    idle(1);
    rd(16'h50C, 32'd4);
    wr(16'h510, 32'd5, 1'b1);
    wr(16'h510, 32'd3);
    wr(16'h514, 32'd1);
    idle(4);
    rd(16'h020, 32'(1) << INT_REC_WMARK | 32'(1) << CAUSE_CONS_REFUSED);
    wr(16'h500, 32'h0000_00A0);
    rec_prod[0] = '0;
    wr(16'h514, 32'd0);
    idle(4);
    wr(16'h020, 32'hFFFF_FFFF);
    wr(16'h03C, 32'd0);
    rd(16'h020, 32'd0);
  endtask

  // The refusal's log entry against back-to-back transfers. A write refused
  // in its first access cycle T sets its cause bit from T+2 and is logged from
  // T+3, the first access cycle of the next transfer.
  task automatic test_cons_refusal_delay();
    logic [15:0] ctrl;
    logic [15:0] cons;
    logic [31:0] entry;
    ctrl  = 16'h400 + 16'(32 * 3);
    cons  = ctrl + 16'h10;
    entry = 32'h8000_0000 | 32'(SRC_REGS) << 8 | 32'(CAUSE_CONS_REFUSED);

    // Overwrite ring of 16384 lines with 100 lines filled
    wr(ctrl + 16'h8, 32'd1);
    wr(ctrl + 16'h14, 32'hFF_FFFF);
    wr(ctrl, 32'h0000_FF03);
    ring_prod[3] = '{wrap: 1'b0, off: 24'd100};
    idle(1);
    wr(16'h03C, 32'd0);
    wr(16'h020, 32'hFFFF_FFFF);

    // Cause bit and log on the next transfer
    wr(cons, 32'd200, 1'b1);
    rd(16'h020, 32'(1) << CAUSE_CONS_REFUSED);
    rd(16'h03C, 32'd1);
    rd(16'h030, entry);
    rd(16'h034, 32'(cons));
    rd(16'h038, 32'd0);

    // Count and overflow as the entry lands behind an earlier one
    wr(cons, 32'd300, 1'b1);
    rd(16'h03C, 32'h8000_0002);
    rd(16'h020, 32'(1) << CAUSE_CONS_REFUSED);
    rd(16'h03C, 32'h8000_0002);

    // A clear on the next transfer removes the new entry
    wr(16'h020, 32'hFFFF_FFFF);
    wr(cons, 32'd400, 1'b1);
    wr(16'h03C, 32'd0);
    rd(16'h03C, 32'd0);
    rd(16'h030, 32'd0);

    // A clear in T+3 removes it
    wr(cons, 32'd500, 1'b1);
    idle(1);
    wr(16'h03C, 32'd0);
    rd(16'h03C, 32'd0);
    rd(16'h030, 32'd0);

    // A value in order is still taken
    wr(cons, 32'd60);
    rd(cons, 32'd60);
    rd(16'h03C, 32'd0);
    wr(ctrl, 32'h0000_FF02);
    ring_prod[3] = '0;
    wr(16'h020, 32'hFFFF_FFFF);
  endtask

  // RING_CONS writes that meet an overwrite move of the same pointer. A move
  // in the setup cycle is checked against, and one in the first access cycle
  // refuses the write and keeps the moved value.
  task automatic cons_write_with_move(input logic [15:0] addr, input logic [31:0] data,
                                      input bit in_access, input hly_ring_ptr_t moved,
                                      input logic expect_err, input logic [3:0] strb = 4'hF);
    fork
      wr(addr, data, expect_err, strb);
      begin
        if (in_access) begin
          @(posedge clk);
          #1;
        end
        ring_cons_set[3] = 1'b1;
        ring_cons[3]     = moved;
        @(posedge clk);
        #1;
        ring_cons_set[3] = 1'b0;
      end
    join
  endtask

  task automatic test_cons_move_race();
    logic [15:0] ctrl;
    logic [15:0] cons;
    logic [31:0] entry;
    ctrl  = 16'h400 + 16'(32 * 3);
    cons  = ctrl + 16'h10;
    entry = 32'h8000_0000 | 32'(SRC_REGS) << 8 | 32'(CAUSE_CONS_REFUSED);
    wr(ctrl + 16'h8, 32'd1);
    wr(ctrl + 16'h14, 32'hFF_FFFF);
    wr(ctrl, 32'h0000_FF03);
    ring_prod[3] = '{wrap: 1'b0, off: 24'd1000};
    idle(1);
    wr(16'h03C, 32'd0);

    // Move in the first access cycle: refused, the move stands, one entry
    cons_write_with_move(cons, 32'd50, 1'b1, '{wrap: 1'b0, off: 24'd100}, 1'b1);
    rd(cons, 32'd100);
    rd(16'h03C, 32'd1);
    rd(16'h030, entry);

    // Move in the setup cycle past the written value: refused for order
    cons_write_with_move(cons, 32'd150, 1'b0, '{wrap: 1'b0, off: 24'd200}, 1'b1);
    rd(cons, 32'd200);
    rd(16'h03C, 32'h8000_0002);

    // Move in the setup cycle short of the written value: taken
    cons_write_with_move(cons, 32'd400, 1'b0, '{wrap: 1'b0, off: 24'd300}, 1'b0);
    rd(cons, 32'd400);

    // Strobes merge into the moved pointer
    cons_write_with_move(cons, 32'h0000_00F2, 1'b0, '{wrap: 1'b0, off: 24'h000_1F0}, 1'b0, 4'h1);
    rd(cons, 32'h0000_01F2);
    rd(16'h03C, 32'h8000_0002);
    wr(16'h03C, 32'd0);
    wr(ctrl, 32'h0000_FF02);
    ring_prod[3] = '0;
    wr(16'h020, 32'hFFFF_FFFF);
  endtask

  task automatic test_channels_and_maint();
    int prior;
    prior = resync_pulses[5];
    wr(16'h654, 32'hDEAD_BEEF);
    wr(16'h650, 32'h3);
    rd(16'h650, 32'h1);
    rd(16'h654, 32'hDEAD_BEEF);
    check(chan[5].en && chan[5].start_seq == 32'hDEAD_BEEF, "channel outputs");
    check(resync_pulses[5] == prior + 1, "one resync pulse");
    ch_expect[5] = 32'h1234_5678;
    rd(16'h658, 32'h1234_5678);

    wr(16'h704, 32'hFFFF_FFFF);
    rd(16'h704, 32'hFFFF_FFC0);
    wr(16'h708, 32'h0000_01AB);
    rd(16'h708, 32'h0000_00AB);
    wr(16'h70C, 32'h1234_5678);
    rd(16'h70C, 32'h1234_5640);
    wr(16'h710, 32'h0000_0012);
    prior = maint_starts;
    wr(16'h700, 32'h8000_0057);

    // The engine is busy from the cycle after the START pulse
    maint_busy = 1'b1;
    rd(16'h714, 32'd1);
    rd(16'h700, 32'h0000_0057);
    check(
        maint_starts == prior + 1 && maint.op == MAINT_OP_CLEAN_INV
          && maint.scope == MAINT_SCOPE_PART && maint.part == 3'd5
          && maint.first == {8'hAB, 26'h3FF_FFFF} && maint.last == {8'h12, 26'h048_D159},
        "maintenance command outputs");
    wr(16'h700, 32'h8000_0011, 1'b1);
    wr(16'h700, 32'h0000_0011);
    rd(16'h714, 32'd1);
    rd(16'h008, 32'h5);
    maint_kept = 32'd77;
    rd(16'h718, 32'd77);
    check(maint_starts == prior + 1, "no start while busy");
    maint_busy = 1'b0;
    @(posedge clk);
    #1;
    maint_done = 1'b1;
    @(posedge clk);
    #1;
    maint_done = 1'b0;
    rd(16'h020, 32'(1) << INT_MAINT_DONE);
    wr(16'h020, 32'(1) << INT_MAINT_DONE);
  endtask

  // Class counters of channels 8 to 15 lie in a block of their own
  function automatic logic [15:0] class_addr(int ch, int k);
    return (ch < PORT_CHANNELS) ? 16'hA00 + 16'(64 * ch + 8 * k)
        : 16'hE00 + 16'(64 * (ch - PORT_CHANNELS) + 8 * k);
  endfunction

  task automatic test_counters();
    int prior;
    for (int p = 0; p < PARTS; p++) begin
      part_count[p] = '{
          occ: {rand32(), rand32()},
          hit: {rand32(), rand32()},
          miss: {rand32(), rand32()}
      };
    end
    for (int ch = 0; ch < CHANNELS; ch++) begin
      for (int k = 0; k < CLASSES; k++) begin
        ch_class[ch][k] = {rand32(), rand32()};
      end
    end
    for (int r = 0; r < RINGS; r++) begin
      ring_loss[r] = {rand32(), rand32()};
    end
    prior = snapshot_pulses;
    wr(16'h800, 32'h1);
    idle(2);
    check(snapshot_pulses == prior + 1, "snapshot pulse");
    for (int p = 0; p < PARTS; p++) begin
      rd(16'h900 + 16'(32 * p), part_count[p].occ[31:0]);
      rd(16'h904 + 16'(32 * p), part_count[p].occ[63:32]);
      rd(16'h908 + 16'(32 * p), part_count[p].hit[31:0]);
      rd(16'h90C + 16'(32 * p), part_count[p].hit[63:32]);
      rd(16'h910 + 16'(32 * p), part_count[p].miss[31:0]);
      rd(16'h914 + 16'(32 * p), part_count[p].miss[63:32]);
    end
    for (int ch = 0; ch < CHANNELS; ch++) begin
      for (int k = 0; k < CLASSES; k++) begin
        rd(class_addr(ch, k), ch_class[ch][k][31:0]);
        rd(class_addr(ch, k) + 16'h4, ch_class[ch][k][63:32]);
      end
    end
    for (int r = 0; r < RINGS; r++) begin
      rd(16'h418 + 16'(32 * r), ring_loss[r][31:0]);
      rd(16'h41C + 16'(32 * r), ring_loss[r][63:32]);
    end
    for (int p = 0; p < PARTS; p++) begin
      for (int m = 0; m < MEM_PORTS; m++) begin
        mem_count[p][m] = '{rd: {rand32(), rand32()}, wr: {rand32(), rand32()}};
      end
    end
    for (int p = 0; p < PARTS; p++) begin
      for (int m = 0; m < MEM_PORTS; m++) begin
        rd(16'hC00 + 16'(64 * p + 32 * m), mem_count[p][m].rd[31:0]);
        rd(16'hC04 + 16'(64 * p + 32 * m), mem_count[p][m].rd[63:32]);
        rd(16'hC08 + 16'(64 * p + 32 * m), mem_count[p][m].wr[31:0]);
        rd(16'hC0C + 16'(64 * p + 32 * m), mem_count[p][m].wr[63:32]);
      end
    end
  endtask

  // BW_CTRL fields reach the settings, and a setting that would stop a
  // partition's reads is refused as a whole, also through byte strobes
  function automatic logic bw_refused(logic [31:0] value);
    return (value[1:0] == 2'd3) || (value[1:0] == 2'd2 && value[13:2] == '0)
        || (value[1:0] != 2'd0 && value[25:16] == '0);
  endfunction

  task automatic test_bandwidth();
    logic [31:0] value;
    for (int p = 0; p < PARTS; p++) begin
      value = 32'(p % 3) | 32'(p * 100 + 1) << 2 | 32'(p * 64 + 16) << 16;
      wr(16'h0C0 + 16'(4 * p), value | 32'hFC00_C000);
      rd(16'h0C0 + 16'(4 * p), value);
    end
    idle(1);
    for (int p = 0; p < PARTS; p++) begin
      check(cfg.bw[p].mode == hly_bw_mode_e'(p % 3) && cfg.bw[p].rate == 12'(p * 100 + 1)
            && cfg.bw[p].burst == 10'(p * 64 + 16), $sformatf("bandwidth settings of partition %0d", p));
    end

    // Refused settings leave the register and the settings as they were
    wr(16'h0C4, 32'h0010_0007, 1'b1);
    wr(16'h0C4, 32'h0010_0002, 1'b1);
    wr(16'h0C4, 32'h0000_0005, 1'b1);
    wr(16'h0C4, 32'h0000_0003, 1'b1, 4'b0001);
    wr(16'h0C4, 32'h0000_0000, 1'b1, 4'b0100);
    rd(16'h0C4, 32'h0050_0195);
    check(cfg.bw[1].mode == BW_SOFT && cfg.bw[1].burst == 10'd80, "refused settings kept");

    // Off takes any rate and burst, and the strobes merge into the held value
    wr(16'h0C4, 32'h0000_0000, 1'b0, 4'b0001);
    rd(16'h0C4, 32'h0050_0100);
    wr(16'h0C4, 32'h0000_0000);
    rd(16'h0C4, 32'h0000_0000);
    for (int p = 0; p < PARTS; p++) begin
      wr(16'h0C0 + 16'(4 * p), 32'h0);
    end
    idle(1);
    check(cfg.bw == '0, "bandwidth settings back at reset");
  endtask

  // Random writes with random strobes against a model of the plain registers
  task automatic test_random_access();
    logic [31:0] model       [logic [15:0]];
    logic [31:0] mask        [logic [15:0]];
    logic [15:0] addrs       [$];
    logic [15:0] addr;
    logic [31:0] data;
    logic [31:0] merged;
    logic [31:0] strobe_bits;
    logic [ 3:0] strb;
    logic        expect_err;
    int          writes;
    int          refusals;

    mask[16'h010] = 32'h0000_00FF;
    mask[16'h014] = 32'h0000_00FF;
    mask[16'h018] = 32'h00FF_FFFF;
    mask[16'h024] = EXP_INT_BITS;
    for (int p = 0; p < PARTS; p++) begin
      mask[16'h040+16'(4*p)] = 32'h0000_FFFF;
      mask[16'h0C0+16'(4*p)] = 32'h03FF_3FFF;
    end
    for (int w = 0; w < WINDOWS; w++) begin
      mask[16'h100+16'(16*w)] = EXP_WIN_CTRL_BITS;
      mask[16'h104+16'(16*w)] = 32'h000F_FFFF;
      mask[16'h108+16'(16*w)] = 32'h000F_FFFF;
      mask[16'h10C+16'(16*w)] = 32'h000F_FFFF;
    end
    for (int r = 0; r < RINGS; r++) begin
      mask[16'h300+16'(32*r)] = 32'h0000_0007;
      mask[16'h304+16'(32*r)] = 32'h00FF_FFFF;
      mask[16'h400+16'(32*r)] = 32'h0000_FF0F;
      mask[16'h404+16'(32*r)] = 32'h000F_FFFF;
      mask[16'h408+16'(32*r)] = 32'h0000_00FF;
      mask[16'h414+16'(32*r)] = 32'h00FF_FFFF;
    end
    for (int p = 0; p < PORTS; p++) begin
      mask[16'h500+16'(32*p)] = 32'h0000_00E1;
      mask[16'h504+16'(32*p)] = 32'h000F_FFFF;
      mask[16'h508+16'(32*p)] = 32'h0000_00FF;
      mask[16'h514+16'(32*p)] = 32'h00FF_FFFF;
    end
    for (int ch = 0; ch < CHANNELS; ch++) begin
      mask[16'h600+16'(16*ch)] = 32'h0000_0001;
      mask[16'h604+16'(16*ch)] = 32'hFFFF_FFFF;
    end
    mask[16'h704] = 32'hFFFF_FFC0;
    mask[16'h708] = 32'h0000_00FF;
    mask[16'h70C] = 32'hFFFF_FFC0;
    mask[16'h710] = 32'h0000_00FF;

    // Start from what the registers hold now
    foreach (mask[key]) begin
      logic [31:0] rdata;
      logic        slverr;
      apb(1'b0, key, '0, '0, rdata, slverr);
      model[key] = rdata;
      addrs.push_back(key);
    end

    writes   = 0;
    refusals = 0;
    repeat (3000) begin
      addr = addrs[$urandom_range(addrs.size()-1)];
      if ($urandom_range(2) == 0) begin
        rd(addr, model[addr]);
        continue;
      end
      data = rand32();
      strb = 4'($urandom);
      for (int lane = 0; lane < 4; lane++) begin
        strobe_bits[lane*8+:8] = {8{strb[lane]}};
      end
      merged = ((model[addr] & ~strobe_bits) | (data & strobe_bits)) & mask[addr];

      // Refusal rules of the plain registers
      expect_err = 1'b0;
      if (addr[15:8] == 8'h01 && addr[3:0] == 4'h0 && merged[3:2] == 2'd3) begin
        expect_err = 1'b1;
      end
      if (addr[15:8] == 8'h04 && model[{addr[15:5], 5'h00}][0]
          && (addr[4:0] == 5'h04 || addr[4:0] == 5'h08
              || (addr[4:0] == 5'h00 && merged != (model[addr] & ~32'd1)))) begin
        expect_err = 1'b1;
      end
      if (addr[15:8] == 8'h04 && addr[4:0] == 5'h00 && merged[0] && merged[2:1] == 2'd3
          && !post_fits(model[addr-16'h100+16'h4], model[addr+16'h8], model[addr-16'h100])) begin
        expect_err = 1'b1;
      end
      if (addr[15:8] == 8'h03 && (model[addr[15:0]+16'h100-16'(addr[4:0])][0]
          || (addr[4:0] == 5'h00 && (merged < 1 || merged > 4))
          || (addr[4:0] == 5'h04 && !post_fits(merged, model[addr+16'h104], model[addr-16'h4]))))
      begin
        expect_err = 1'b1;
      end
      if (addr[15:5] == 11'h006 && bw_refused(merged)) begin
        expect_err = 1'b1;
      end
      if (addr[15:8] == 8'h05 && model[{addr[15:5], 5'h00}][0] && addr[4:0] != 5'h14
          && !(addr[4:0] == 5'h00 && merged == (model[addr] & ~32'd1))) begin
        expect_err = 1'b1;
      end
      wr(addr, data, expect_err, strb);
      if (expect_err) begin
        refusals++;
      end else begin
        model[addr] = merged;
        writes++;
      end
    end
    foreach (model[key]) begin
      rd(key, model[key]);
    end
    check(writes > 500 && refusals > 20, $sformatf(
          "random access: %0d writes, %0d refusals", writes, refusals));
    $display("random access: %0d writes, %0d refusals", writes, refusals);

    // Leave rings and the record ring disabled, interrupts masked
    for (int r = 0; r < RINGS; r++) begin
      wr(16'h400 + 16'(32 * r), model[16'h400+16'(32*r)] & ~32'd1);
    end
    for (int p = 0; p < PORTS; p++) begin
      wr(16'h500 + 16'(32 * p), model[16'h500+16'(32*p)] & ~32'd1);
    end
    wr(16'h024, 32'd0);
    wr(16'h020, 32'hFFFF_FFFF);
  endtask

  // ==========================================================================
  // Sections of the second stash port
  // ==========================================================================

  function automatic logic [15:0] rec_addr(int p, int word);
    return 16'h500 + 16'(32 * p + 4 * word);
  endfunction

  function automatic hly_err_t stash_err(int src);
    return '{cause: ERR_STASH_PROTO, src: 4'(src), addr: '0};
  endfunction

  // Each port's record-ring registers, their write rules, REC_CONS refusals
  // and the watermark cause of each port
  task automatic test_record_rings();
    logic [31:0] entry;
    entry = 32'h8000_0000 | 32'(SRC_REGS) << 8 | 32'(CAUSE_CONS_REFUSED);

    // Reset values
    for (int p = 0; p < PORTS; p++) begin
      rd(rec_addr(p, 0), 32'd0);
      rd(rec_addr(p, 1), 32'd0);
      rd(rec_addr(p, 2), 32'd1);
      rd(rec_addr(p, 3), 32'd0);
      rd(rec_addr(p, 4), 32'd0);
      rd(rec_addr(p, 5), 32'd0);
    end

    // Settings of each port reach its own output only
    wr(rec_addr(0, 5), 32'hFFFF_FFFF);
    wr(rec_addr(1, 5), 32'hFFFF_FFFF);
    wr(rec_addr(0, 1), 32'hFFF0_0111);
    wr(rec_addr(0, 2), 32'h0000_0102);
    wr(rec_addr(0, 0), 32'h0000_0041);
    wr(rec_addr(1, 1), 32'h000A_B222);
    wr(rec_addr(1, 2), 32'd3);
    wr(rec_addr(1, 0), 32'h0000_00C0);
    rd(rec_addr(0, 0), 32'h0000_0041);
    rd(rec_addr(0, 1), 32'h0000_0111);
    rd(rec_addr(0, 2), 32'h0000_0002);
    rd(rec_addr(1, 0), 32'h0000_00C0);
    rd(rec_addr(1, 1), 32'h000A_B222);
    rd(rec_addr(1, 2), 32'h0000_0003);
    check(rec[0].en && rec[0].part == 3'd2 && rec[0].base == 20'h00111 && rec[0].size == 8'd2,
          "port 0 record ring outputs");
    check(!rec[1].en && rec[1].part == 3'd6 && rec[1].base == 20'hAB222 && rec[1].size == 8'd3,
          "port 1 record ring outputs");

    // Port 0 enabled refuses its settings, port 1 disabled takes its own
    wr(rec_addr(0, 1), 32'h0000_0999, 1'b1);
    wr(rec_addr(0, 2), 32'd5, 1'b1);
    wr(rec_addr(0, 0), 32'h0000_0061, 1'b1);
    wr(rec_addr(1, 1), 32'h0000_0333);
    wr(rec_addr(1, 2), 32'd1);
    rd(rec_addr(0, 1), 32'h0000_0111);
    rd(rec_addr(0, 2), 32'h0000_0002);
    rd(rec_addr(1, 1), 32'h0000_0333);
    wr(rec_addr(1, 0), 32'h0000_00C1);
    wr(rec_addr(1, 1), 32'h0000_0444, 1'b1);
    wr(rec_addr(1, 0), 32'h0000_00A1, 1'b1);
    rd(rec_addr(1, 0), 32'h0000_00C1);
    idle(1);
    check(rec[0].en && rec[1].en && rec[1].base == 20'h00333 && rec[1].size == 8'd1,
          "both record rings enabled");

    // REC_CONS of each port is checked against that port's REC_PROD
    rec_prod[0] = '{wrap: 1'b0, off: 24'd20};
    rec_prod[1] = '{wrap: 1'b0, off: 24'd40};
    idle(1);
    rd(rec_addr(0, 3), 32'd20);
    rd(rec_addr(1, 3), 32'd40);
    wr(16'h03C, 32'd0);
    wr(rec_addr(0, 4), 32'd30, 1'b1);
    wr(rec_addr(1, 4), 32'd30);
    wr(rec_addr(1, 4), 32'd41, 1'b1);
    wr(rec_addr(1, 4), 32'd10, 1'b1);
    wr(rec_addr(0, 4), 32'd15);
    rd(rec_addr(0, 4), 32'd15);
    rd(rec_addr(1, 4), 32'd30);
    check(rec[0].cons.off == 24'd15 && rec[1].cons.off == 24'd30, "record consumer outputs");
    rd(16'h03C, 32'h8000_0003);
    rd(16'h030, entry);
    rd(16'h034, 32'(rec_addr(0, 4)));
    wr(16'h03C, 32'd0);
    wr(rec_addr(1, 4), 32'd50, 1'b1);
    rd(16'h030, entry);
    rd(16'h034, 32'(rec_addr(1, 4)));
    wr(16'h03C, 32'd0);
    wr(16'h020, 32'hFFFF_FFFF);

    // Watermark causes: port 1 alone, then port 0 alone
    wr(16'h024, 32'(3) << INT_REC_WMARK);
    wr(rec_addr(1, 5), 32'd10);
    idle(4);
    rd(16'h020, 32'(1) << INT_REC_WMARK1);
    check(irq, "irq follows REC_WMARK1");
    wr(16'h020, 32'(1) << INT_REC_WMARK1);
    idle(2);
    rd(16'h020, 32'(1) << INT_REC_WMARK1);
    rec_prod[1] = '{wrap: 1'b0, off: 24'd35};
    idle(2);
    wr(16'h020, 32'hFFFF_FFFF);
    idle(4);
    rd(16'h020, 32'd0);
    check(!irq, "irq drops with port 1 below its watermark");
    wr(rec_addr(0, 5), 32'd5);
    idle(4);
    rd(16'h020, 32'(1) << INT_REC_WMARK);
    wr(rec_addr(0, 5), 32'd6);
    idle(2);
    wr(16'h020, 32'hFFFF_FFFF);
    idle(4);
    rd(16'h020, 32'd0);

    // A disabled record ring sets no cause whatever its fill
    wr(rec_addr(1, 0), 32'h0000_00C0);
    wr(rec_addr(1, 5), 32'd0);
    idle(4);
    rd(16'h020, 32'd0);

    // Enabling port 1 zeroes its consumer pointer, not port 0's
    wr(rec_addr(1, 5), 32'hFF_FFFF);
    rec_prod[1] = '0;
    wr(rec_addr(1, 0), 32'h0000_00C1);
    rd(rec_addr(1, 4), 32'd0);
    rd(rec_addr(0, 4), 32'd15);

    // Back to reset settings
    wr(rec_addr(0, 0), 32'h0000_0040);
    wr(rec_addr(1, 0), 32'h0000_00C0);
    rec_prod = '0;
    for (int p = 0; p < PORTS; p++) begin
      wr(rec_addr(p, 0), 32'd0);
      wr(rec_addr(p, 1), 32'd0);
      wr(rec_addr(p, 2), 32'd1);
      wr(rec_addr(p, 5), 32'd0);
    end
    wr(16'h024, 32'd0);
    wr(16'h020, 32'hFFFF_FFFF);
    rd(16'h020, 32'd0);
    rd(16'h03C, 32'd0);
  endtask

  // Sixteen channel register sets and both class counter blocks
  task automatic test_channels();
    int          prior [CHANNELS];
    logic [31:0] seq   [CHANNELS];

    for (int ch = 0; ch < CHANNELS; ch++) begin
      seq[ch] = rand32();
      wr(16'h604 + 16'(16 * ch), seq[ch]);
      wr(16'h600 + 16'(16 * ch), 32'(ch % 3 != 0));
      ch_expect[ch] = rand32();
    end
    idle(1);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      rd(16'h600 + 16'(16 * ch), 32'(ch % 3 != 0));
      rd(16'h604 + 16'(16 * ch), seq[ch]);
      rd(16'h608 + 16'(16 * ch), ch_expect[ch]);
      check(chan[ch].en == (ch % 3 != 0) && chan[ch].start_seq == seq[ch],
            $sformatf("channel %0d outputs", ch));
    end

    // A resync pulses its own channel only
    for (int ch = 0; ch < CHANNELS; ch++) begin
      prior[ch] = resync_pulses[ch];
    end
    wr(16'h600 + 16'(16 * 11), 32'h3);
    wr(16'h600 + 16'(16 * 3), 32'h2);
    idle(2);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      check(resync_pulses[ch] == prior[ch] + int'(ch == 11 || ch == 3),
            $sformatf("resync pulses of channel %0d", ch));
    end
    rd(16'h600 + 16'(16 * 11), 32'h1);
    rd(16'h600 + 16'(16 * 3), 32'h0);
    check(chan[11].en && !chan[3].en, "resync writes set EN from bit 0");

    // Class counters of both ports, each at its own address
    for (int ch = 0; ch < CHANNELS; ch++) begin
      for (int k = 0; k < CLASSES; k++) begin
        ch_class[ch][k] = {rand32(), rand32()};
      end
    end
    wr(16'h800, 32'h1);
    idle(2);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      for (int k = 0; k < CLASSES; k++) begin
        rd(class_addr(ch, k), ch_class[ch][k][31:0]);
        rd(class_addr(ch, k) + 16'h4, ch_class[ch][k][63:32]);
      end
    end
    rd(16'hE28, '0, 1'b1);
    rd(16'hFE8, '0, 1'b1);
    wr(16'hE08, 32'd0, 1'b1);

    for (int ch = 0; ch < CHANNELS; ch++) begin
      wr(16'h600 + 16'(16 * ch), 32'd0);
      wr(16'h604 + 16'(16 * ch), 32'd0);
    end
  endtask

  // A write to ring 5's RING_CTRL with INFLIGHT set for one cycle, either the
  // setup cycle or the first access cycle of the write
  task automatic port_write_with_flag(input logic [15:0] addr, input logic [31:0] data,
                                      input bit in_access, input logic expect_err);
    fork
      wr(addr, data, expect_err);
      begin
        if (in_access) begin
          @(posedge clk);
          #1;
        end
        ring_inflight[5] = 1'b1;
        @(posedge clk);
        #1;
        ring_inflight[5] = 1'b0;
      end
    join
  endtask

  // RING_CTRL.PORT, INFLIGHT, the refusal of a port change while bursts are
  // in flight, and stash port 1's error source
  task automatic test_ring_port();
    logic [15:0] ctrl;
    hly_err_t    entries[N_ERR];
    ctrl = 16'h400 + 16'(32 * 5);
    ring_inflight = '0;

    // Watermark above any fill, so the enabled ring sets no cause
    wr(ctrl + 16'h14, 32'h00FF_FFFF);

    // PORT is taken while disabled and reaches the output
    wr(ctrl, 32'h0000_F00A);
    rd(ctrl, 32'h0000_F00A);
    check(ring[5].port && ring[5].policy == POLICY_OVERWRITE && ring[5].channel_map == 8'hF0,
          "ring port output");
    wr(ctrl, 32'h0000_F002);
    rd(ctrl, 32'h0000_F002);
    check(!ring[5].port, "ring back on port 0");
    wr(ctrl, 32'h0000_F00A);

    // INFLIGHT reads the ring manager's flag, and writes to it are ignored
    ring_inflight[5] = 1'b1;
    idle(1);
    rd(ctrl, 32'h0001_F00A);
    rd(16'h400 + 16'(32 * 4), 32'h0000_0000);
    wr(ctrl, 32'h0001_F00A);
    ring_inflight[5] = 1'b0;
    idle(1);
    rd(ctrl, 32'h0000_F00A);
    wr(ctrl, 32'h0001_F00A);
    rd(ctrl, 32'h0000_F00A);

    // Disabled with bursts in flight: a port change is refused, other
    // fields are taken, also through strobes that keep PORT
    ring_inflight[5] = 1'b1;
    idle(1);
    wr(16'h03C, 32'd0);
    wr(ctrl, 32'h0000_F002, 1'b1);
    wr(ctrl, 32'h0001_F002, 1'b1);
    wr(ctrl, 32'h0000_0000, 1'b1, 4'b0001);
    rd(ctrl, 32'h0001_F00A);
    check(ring[5].port, "refused port change kept the port");
    wr(ctrl, 32'h0000_F00C);
    rd(ctrl, 32'h0001_F00C);
    wr(ctrl, 32'h0000_0000, 1'b0, 4'b0010);
    rd(ctrl, 32'h0001_000C);
    wr(ctrl, 32'h0000_3C0C);
    rd(ctrl, 32'h0001_3C0C);

    // Enabled with bursts in flight: a port change is refused, and a write
    // of the read value with EN cleared is taken
    wr(ctrl, 32'h0000_3C0D);
    rd(ctrl, 32'h0001_3C0D);
    wr(ctrl, 32'h0000_3C05, 1'b1);
    wr(ctrl, 32'h0001_3C0C);
    rd(ctrl, 32'h0001_3C0C);
    idle(1);
    check(!ring[5].en && ring[5].port, "ring disabled on port 1");

    // A refused write logs nothing
    rd(16'h03C, 32'd0);
    rd(16'h020, 32'd0);

    // The change is taken once INFLIGHT reads 0
    ring_inflight[5] = 1'b0;
    idle(2);
    wr(ctrl, 32'h0000_3C04);
    rd(ctrl, 32'h0000_3C04);
    idle(1);
    check(!ring[5].port && ring[5].policy == POLICY_DROP_NEWEST,
          "port change taken after the drain");

    // INFLIGHT counts in the write's first access cycle, not in its setup cycle
    port_write_with_flag(ctrl, 32'h0000_3C0C, 1'b0, 1'b0);
    rd(ctrl, 32'h0000_3C0C);
    port_write_with_flag(ctrl, 32'h0000_3C04, 1'b1, 1'b1);
    rd(ctrl, 32'h0000_3C0C);
    check(ring[5].port, "port change refused in the flag's cycle");

    // Another ring's flag does not hold this ring
    ring_inflight = 8'hFF & ~8'(1 << 5);
    idle(1);
    wr(ctrl, 32'h0000_3C0C);
    rd(ctrl, 32'h0000_3C0C);
    for (int r = 0; r < RINGS; r++) begin
      if (r != 5) begin
        rd(16'h400 + 16'(32 * r), 32'h0001_0000);
      end
    end
    ring_inflight = '0;
    wr(ctrl, 32'd0);
    wr(ctrl + 16'h14, 32'd0);
    rd(ctrl, 32'd0);

    // Stash port 1 logs with source 7, port 0 with source 4
    for (int idx = 0; idx < N_ERR; idx++) begin
      entries[idx] = '0;
    end
    entries[2] = stash_err(ERR_SRC_STASH1);
    raise_errors(4'b0100, entries);
    rd(16'h030, 32'h8000_0000 | 32'(ERR_SRC_STASH1) << 8 | 32'(ERR_STASH_PROTO));
    rd(16'h034, 32'd0);
    rd(16'h03C, 32'd1);
    rd(16'h020, 32'(1) << ERR_STASH_PROTO);
    wr(16'h03C, 32'd0);
    entries[1] = stash_err(ERR_SRC_STASH);
    entries[1].cause = ERR_STASH_NOWIN;
    entries[1].addr = pa_t'(40'h12_3456_7840);
    raise_errors(4'b0110, entries);
    rd(16'h030, 32'h8000_0000 | 32'(ERR_SRC_STASH) << 8 | 32'(ERR_STASH_NOWIN));
    rd(16'h034, 32'h3456_7840);
    rd(16'h038, 32'h12);
    rd(16'h03C, 32'h8000_0002);
    wr(16'h03C, 32'd0);
    wr(16'h020, 32'hFFFF_FFFF);
  endtask

  // ==========================================================================
  // Trigger capture
  // ==========================================================================

  localparam int unsigned LINES_PER_MB = 16384;
  localparam int unsigned BURST = 64;
  localparam logic [31:0] INT_CAP_MISS_BIT = 32'h0020_0000;
  localparam logic [31:0] INT_CAP_LOCK_BIT = 32'h0040_0000;
  localparam logic [31:0] INT_RING_WMARK_BIT = 32'h0004_0000;

  // Pulse kinds in the pulse log
  localparam logic [7:0] PULSE_TRIGGER = 8'd1;
  localparam logic [7:0] PULSE_MISS = 8'd2;
  localparam logic [7:0] PULSE_FREE = 8'd3;

  int          cycle;
  int          first_access;

  // Counter values forced into the event unit
  logic [RINGS-1:0][CAP_MISSED_W-1:0] missed_preset;

  logic        setup_seen;
  int          pulse_cycle[$];
  logic [31:0] pulse_what [$];

  // Every capture pulse, with its cycle, and the first access cycle of the
  // latest transfer
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle      = 0;
      setup_seen = 1'b0;
    end else begin
      if (psel && penable && setup_seen) begin
        first_access = cycle;
      end
      setup_seen = psel && !penable;
      for (int r = 0; r < RINGS; r++) begin
        if (cap_trigger[r]) begin
          pulse_cycle.push_back(cycle);
          pulse_what.push_back({PULSE_TRIGGER, 8'(r), 16'h0000});
        end
        if (cap_miss[r]) begin
          pulse_cycle.push_back(cycle);
          pulse_what.push_back({PULSE_MISS, 8'(r), 16'h0000});
        end
        if (cap_free[r] != '0) begin
          pulse_cycle.push_back(cycle);
          pulse_what.push_back({PULSE_FREE, 8'(r), cap_free[r]});
        end
      end
      cycle++;
    end
  end

  function automatic logic [15:0] cap_addr(int r, int word);
    return 16'h300 + 16'(32 * r + 4 * word);
  endfunction

  function automatic logic [15:0] ring_addr(int r, int word);
    return 16'h400 + 16'(32 * r + 4 * word);
  endfunction

  // Largest CAP_POST of a ring, below zero when a segment is shorter than a burst
  function automatic longint post_limit(logic [31:0] size, logic [31:0] log2_segs);
    return longint'((size * LINES_PER_MB) >> log2_segs) - longint'(BURST);
  endfunction

  function automatic logic post_fits(logic [31:0] post, logic [31:0] size, logic [31:0] log2_segs);
    return longint'(post) <= post_limit(size, log2_segs);
  endfunction

  function automatic logic [31:0] status_word(hly_cap_status_t status);
    return 32'(status.locked) | 32'(status.active) << 16 | 32'(status.reserved) << 20
        | 32'(status.closing) << 24 | 32'(status.state) << 28;
  endfunction

  // A random status that keeps the field rules: RESERVED only while armed or
  // post, CLOSING only while closing, segments below 2^K
  function automatic hly_cap_status_t random_status(int log2_segs, int idle_pct);
    hly_cap_status_t status;
    seg_mask_t       all_segs;
    int              segs;
    segs          = 1 << log2_segs;
    status        = '0;
    status.state  = hly_cap_state_e'($urandom_range(3));
    if ($urandom_range(99) < idle_pct) begin
      status.state = CAP_IDLE;
    end
    status.active = seg_t'($urandom_range(segs - 1));
    all_segs      = seg_mask_t'((1 << segs) - 1);
    case ($urandom_range(3))
      0:       status.locked = '0;
      1:       status.locked = all_segs;
      2:       status.locked = all_segs & ~(seg_mask_t'(1) << $urandom_range(segs - 1));
      default: status.locked = seg_mask_t'($urandom) & all_segs;
    endcase
    if (status.state inside {CAP_ARMED, CAP_POST}) begin
      status.reserved = seg_t'($urandom_range(segs - 1));
    end
    if (status.state == CAP_CLOSING) begin
      status.closing = seg_t'($urandom_range(segs - 1));
    end
    return status;
  endfunction

  // Acceptance rule of a trigger write: an enabled capture ring with no open
  // trigger and a free segment besides the active one
  function automatic logic trigger_accepted(logic [31:0] ring_ctrl, int log2_segs,
                                            hly_cap_status_t status);
    if (!ring_ctrl[0] || ring_ctrl[2:1] != 2'd3 || status.state != CAP_IDLE) begin
      return 1'b0;
    end
    for (int seg = 0; seg < (1 << log2_segs); seg++) begin
      if (seg != int'(status.active) && !status.locked[seg]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic clear_pulses();
    pulse_cycle.delete();
    pulse_what.delete();
  endtask

  // The pulses of the latest transfer, each in the cycle after its first
  // access cycle
  task automatic check_pulses(input logic [31:0] expected[$], input string what);
    idle(2);
    check(pulse_what.size() == expected.size(), $sformatf(
          "%s: %0d capture pulses, %0d expected", what, pulse_what.size(), expected.size()));
    for (int idx = 0; idx < expected.size() && idx < pulse_what.size(); idx++) begin
      check(pulse_what[idx] == expected[idx], $sformatf(
            "%s: pulse %h, %h expected", what, pulse_what[idx], expected[idx]));
      check(pulse_cycle[idx] == first_access + 1, $sformatf(
            "%s: pulse in cycle %0d, first access cycle %0d", what, pulse_cycle[idx],
            first_access));
    end
    clear_pulses();
  endtask

  task automatic cap_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           input logic expect_err, input logic [31:0] expected[$],
                           input string what);
    clear_pulses();
    wr(addr, data, expect_err, strb);
    check_pulses(expected, what);
  endtask

  // Refused trigger, CAP_MISSED on the next transfer and the missed count of
  // the other rings
  task automatic check_missed(input longint missed[RINGS]);
    for (int r = 0; r < RINGS; r++) begin
      rd(cap_addr(r, 5), 32'(missed[r]));
    end
  endtask

  task automatic test_capture();
    logic            [31:0] ring_ctrl[RINGS];
    logic            [31:0] ring_size[RINGS];
    logic            [31:0] log2_segs[RINGS];
    logic            [31:0] post     [RINGS];
    longint                 missed   [RINGS];
    logic            [31:0] none     [$];
    logic            [31:0] pulses   [$];
    logic            [31:0] data;
    logic            [31:0] merged;
    logic            [31:0] strobe_bits;
    logic            [ 3:0] strb;
    logic                   expect_err;
    logic                   go;
    logic                   accepted;
    int                     r;
    int                     word;
    int                     triggers;
    int                     misses;
    int                     refusals;
    int                     access;
    hly_cap_status_t        status;

    none = {};
    for (int ring_idx = 0; ring_idx < RINGS; ring_idx++) begin
      ring_ctrl[ring_idx] = 32'd0;
      ring_size[ring_idx] = 32'd1;
      log2_segs[ring_idx] = 32'd1;
      post[ring_idx]      = 32'd0;
      missed[ring_idx]    = 0;
    end
    cap_status = '0;
    cap_lock   = '0;

    // A trigger on a disabled ring right after reset is refused and counted
    clear_pulses();
    wr(cap_addr(0, 2), 32'd1, 1'b1);
    access = first_access;
    rd(cap_addr(0, 5), 32'd1);
    rd(16'h020, INT_CAP_MISS_BIT);
    missed[0] = 1;
    check(pulse_what.size() == 1 && pulse_what[0] == {PULSE_MISS, 8'd0, 16'h0000}
          && pulse_cycle[0] == access + 1, "miss pulse of the first trigger");
    clear_pulses();
    wr(16'h020, 32'hFFFF_FFFF);

    // Reset values of every ring
    for (int ring_idx = 0; ring_idx < RINGS; ring_idx++) begin
      rd(cap_addr(ring_idx, 0), 32'd1);
      rd(cap_addr(ring_idx, 1), 32'd0);
      rd(cap_addr(ring_idx, 2), 32'd0);
      rd(cap_addr(ring_idx, 3), 32'd0);
      rd(cap_addr(ring_idx, 4), 32'd0);
      check(cap[ring_idx].log2_segs == 3'd1 && cap[ring_idx].post == '0,
            $sformatf("capture settings of ring %0d after reset", ring_idx));
      wr(ring_addr(ring_idx, 5), 32'h00FF_FFFF);
    end
    check_missed(missed);

    // ------------------------------------------------------------------------
    // Settings: random writes of RING_CTRL, RING_SIZE, CAP_CTRL and CAP_POST
    // ------------------------------------------------------------------------

    refusals = 0;
    repeat (1500) begin
      r = $urandom_range(RINGS - 1);
      word = $urandom_range(3);
      strb = ($urandom_range(1) == 0) ? 4'hF : 4'($urandom);
      for (int lane = 0; lane < 4; lane++) begin
        strobe_bits[lane*8+:8] = {8{strb[lane]}};
      end
      case (word)
        // RING_CTRL, mostly enabling or disabling a capture ring
        0: begin
          data = rand32();
          if ($urandom_range(3) != 0) begin
            data[2:1] = 2'd3;
          end
          merged = ((ring_ctrl[r] & ~strobe_bits) | (data & strobe_bits)) & 32'h0000_FF0F;
          if (ring_ctrl[r][0]) begin
            expect_err = (merged != (ring_ctrl[r] & ~32'd1));
          end else begin
            expect_err = merged[0] && merged[2:1] == 2'd3 && !post_fits(
                post[r], ring_size[r], log2_segs[r]);
          end
          wr(ring_addr(r, 0), data, expect_err, strb);
          if (!expect_err) ring_ctrl[r] = merged;
        end
        // RING_SIZE, small sizes and 0 most often
        1: begin
          data = rand32();
          if ($urandom_range(1) == 0) begin
            data[7:0] = 8'($urandom_range(3));
          end
          merged = ((ring_size[r] & ~strobe_bits) | (data & strobe_bits)) & 32'h0000_00FF;
          expect_err = ring_ctrl[r][0];
          wr(ring_addr(r, 2), data, expect_err, strb);
          if (!expect_err) ring_size[r] = merged;
        end
        // CAP_CTRL
        2: begin
          data = rand32();
          merged = ((log2_segs[r] & ~strobe_bits) | (data & strobe_bits)) & 32'h0000_0007;
          expect_err = ring_ctrl[r][0] || merged < 1 || merged > 4;
          wr(cap_addr(r, 0), data, expect_err, strb);
          if (!expect_err) log2_segs[r] = merged;
        end
        // CAP_POST at, around and far from its limit
        default: begin
          case ($urandom_range(5))
            0: data = 32'(post_limit(ring_size[r], log2_segs[r]));
            1: data = 32'(post_limit(ring_size[r], log2_segs[r]) + 1);
            2: data = 32'(post_limit(ring_size[r], log2_segs[r]) - 1);
            3: data = 32'd0;
            4: data = rand32() & 32'h0000_FFFF;
            default: data = rand32();
          endcase
          merged = ((post[r] & ~strobe_bits) | (data & strobe_bits)) & 32'h00FF_FFFF;
          expect_err = ring_ctrl[r][0] || !post_fits(merged, ring_size[r], log2_segs[r]);
          wr(cap_addr(r, 1), data, expect_err, strb);
          if (!expect_err) post[r] = merged;
        end
      endcase
      refusals += int'(expect_err);
      if ($urandom_range(15) == 0) begin
        rd(ring_addr(r, 0), ring_ctrl[r]);
        rd(ring_addr(r, 2), ring_size[r]);
        rd(cap_addr(r, 0), log2_segs[r]);
        rd(cap_addr(r, 1), post[r]);
        check(cap[r].log2_segs == 3'(log2_segs[r]) && cap[r].post == 24'(post[r]),
              $sformatf("capture settings of ring %0d", r));
      end
    end
    $display("capture settings: %0d refusals", refusals);
    check(refusals > 200, $sformatf("capture settings: %0d refusals", refusals));
    check(pulse_what.size() == 0, "settings writes give no capture pulse");
    for (int ring_idx = 0; ring_idx < RINGS; ring_idx++) begin
      rd(ring_addr(ring_idx, 0), ring_ctrl[ring_idx]);
      rd(ring_addr(ring_idx, 2), ring_size[ring_idx]);
      rd(cap_addr(ring_idx, 0), log2_segs[ring_idx]);
      rd(cap_addr(ring_idx, 1), post[ring_idx]);
    end

    // Settings refusals answer PSLVERR, log nothing and set no cause
    rd(16'h03C, 32'd0);
    rd(16'h020, 32'd0);

    // Directed cases on ring 6: the limit of 1 MiB in two and in sixteen
    // segments, a shrink after CAP_POST, and size 0
    r = 6;
    wr(ring_addr(r, 0), ring_ctrl[r] & ~32'd1);
    wr(ring_addr(r, 0), 32'd0);
    wr(ring_addr(r, 2), 32'd1);
    wr(cap_addr(r, 0), 32'd1);
    wr(cap_addr(r, 1), 32'd8129, 1'b1);
    wr(cap_addr(r, 1), 32'd8128);
    wr(cap_addr(r, 0), 32'd4);
    wr(ring_addr(r, 0), 32'h0000_0107, 1'b1);
    wr(ring_addr(r, 0), 32'h0000_0007, 1'b1, 4'b0001);
    wr(ring_addr(r, 0), 32'h0000_0106);
    rd(ring_addr(r, 0), 32'h0000_0106);
    wr(ring_addr(r, 0), 32'h0000_0105);
    rd(ring_addr(r, 0), 32'h0000_0105);
    wr(cap_addr(r, 0), 32'd1, 1'b1);
    wr(cap_addr(r, 1), 32'd0, 1'b1);
    wr(ring_addr(r, 0), 32'h0000_0104);
    wr(cap_addr(r, 1), 32'd960);
    wr(ring_addr(r, 0), 32'h0000_0107);
    rd(ring_addr(r, 0), 32'h0000_0107);
    wr(cap_addr(r, 1), 32'd960, 1'b1);
    wr(cap_addr(r, 0), 32'd4, 1'b1);
    wr(ring_addr(r, 0), 32'h0000_0106);
    wr(cap_addr(r, 0), 32'd5, 1'b1);
    wr(cap_addr(r, 0), 32'd0, 1'b1);
    wr(cap_addr(r, 0), 32'h0000_0100, 1'b1, 4'b0001);
    wr(cap_addr(r, 0), 32'h0000_0103, 1'b0, 4'b0010);
    rd(cap_addr(r, 0), 32'd4);
    wr(ring_addr(r, 2), 32'd0);
    wr(cap_addr(r, 1), 32'd0, 1'b1);
    wr(ring_addr(r, 0), 32'h0000_0107, 1'b1);
    wr(ring_addr(r, 0), 32'h0000_0105);
    wr(ring_addr(r, 0), 32'h0000_0104);
    wr(ring_addr(r, 2), 32'd255);
    wr(cap_addr(r, 1), 32'h0003_FBC0);
    rd(cap_addr(r, 1), 32'h0003_FBC0);
    wr(cap_addr(r, 1), 32'h0003_FBC1, 1'b1);
    wr(cap_addr(r, 1), 32'hFF00_0000);
    rd(cap_addr(r, 1), 32'h0000_0000);
    check(cap[r].log2_segs == 3'd4 && cap[r].post == 24'd0, "ring 6 capture settings");
    ring_ctrl[r] = 32'h0000_0104;
    ring_size[r] = 32'd255;
    log2_segs[r] = 32'd4;
    post[r]      = 32'd0;
    rd(16'h03C, 32'd0);
    check(pulse_what.size() == 0, "directed settings give no capture pulse");

    // ------------------------------------------------------------------------
    // The window flag and the watermark of each policy
    // ------------------------------------------------------------------------

    r = 2;
    wr(ring_addr(r, 0), ring_ctrl[r] & ~32'd1);
    wr(ring_addr(r, 2), 32'd1);
    wr(cap_addr(r, 1), 32'd0);
    wr(ring_addr(r, 5), 32'd0);
    wr(16'h020, 32'hFFFF_FFFF);
    for (int policy = 0; policy < 4; policy++) begin
      wr(ring_addr(r, 0), 32'(policy) << 1);
      idle(1);
      check(cfg.ring_overwrite[r] == (policy == 1 || policy == 3), $sformatf(
            "overwrite flag of a disabled ring with policy %0d", policy));
      wr(ring_addr(r, 0), 32'(policy) << 1 | 32'd1);
      idle(6);
      check(cfg.ring_overwrite[r] == (policy == 1 || policy == 3), $sformatf(
            "overwrite flag of an enabled ring with policy %0d", policy));
      rd(16'h020, (policy == 3) ? 32'd0 : INT_RING_WMARK_BIT);
      wr(ring_addr(r, 0), 32'(policy) << 1);
      idle(2);
      wr(16'h020, 32'hFFFF_FFFF);
      rd(16'h020, 32'd0);
    end
    ring_prod[r] = '{wrap: 1'b1, off: 24'd5000};
    wr(ring_addr(r, 0), 32'h0000_0007);
    idle(6);
    rd(16'h020, 32'd0);
    wr(ring_addr(r, 0), 32'h0000_0006);
    ring_prod[r] = '0;
    wr(ring_addr(r, 5), 32'h00FF_FFFF);
    ring_ctrl[r] = 32'h0000_0006;
    ring_size[r] = 32'd1;
    post[r]      = 32'd0;

    // ------------------------------------------------------------------------
    // Triggers
    // ------------------------------------------------------------------------

    // Rings 0 to 3 capture with 2 to 16 segments, ring 4 captures disabled,
    // rings 5 and 6 use other policies, and ring 7 stays off
    for (int ring_idx = 0; ring_idx < RINGS; ring_idx++) begin
      wr(ring_addr(ring_idx, 0), ring_ctrl[ring_idx] & ~32'd1);
      wr(ring_addr(ring_idx, 0), 32'd0);
      wr(ring_addr(ring_idx, 2), 32'(1 + ring_idx));
      wr(cap_addr(ring_idx, 0), 32'((ring_idx % 4) + 1));
      wr(cap_addr(ring_idx, 1), 32'd0);
      ring_size[ring_idx] = 32'(1 + ring_idx);
      log2_segs[ring_idx] = 32'((ring_idx % 4) + 1);
      post[ring_idx]      = 32'd0;
      case (ring_idx)
        0, 1, 2, 3: ring_ctrl[ring_idx] = 32'h0000_0007;
        4:          ring_ctrl[ring_idx] = 32'h0000_0006;
        5:          ring_ctrl[ring_idx] = 32'h0000_0005;
        6:          ring_ctrl[ring_idx] = 32'h0000_0003;
        default:    ring_ctrl[ring_idx] = 32'h0000_0000;
      endcase
      wr(ring_addr(ring_idx, 0), ring_ctrl[ring_idx]);
    end
    wr(16'h020, 32'hFFFF_FFFF);

    triggers = 0;
    misses   = 0;
    repeat (1200) begin
      r = ($urandom_range(3) == 0) ? $urandom_range(RINGS - 1) : $urandom_range(3);
      for (int ring_idx = 0; ring_idx < RINGS; ring_idx++) begin
        cap_status[ring_idx] = random_status(int'(log2_segs[ring_idx]), 50);
      end
      data = rand32();
      if ($urandom_range(7) != 0) begin
        data[0] = 1'b1;
      end
      strb = ($urandom_range(3) != 0) ? 4'hF : 4'($urandom);
      go = data[0] && strb[0];
      accepted = trigger_accepted(ring_ctrl[r], int'(log2_segs[r]), cap_status[r]);
      expect_err = go && !accepted;
      pulses = {};
      if (go) begin
        pulses.push_back({accepted ? PULSE_TRIGGER : PULSE_MISS, 8'(r), 16'h0000});
      end
      cap_write(cap_addr(r, 2), data, strb, expect_err, pulses, $sformatf(
                "trigger on ring %0d", r));
      missed[r] += longint'(expect_err);
      triggers += int'(go && accepted);
      misses += int'(expect_err);

      // The count and the cause are there on the next transfer
      if (expect_err || $urandom_range(7) == 0) begin
        if ($urandom_range(1) == 0) begin
          rd(cap_addr(r, 5), 32'(missed[r]));
        end else begin
          rd(16'h020, (misses > 0) ? INT_CAP_MISS_BIT : 32'd0);
        end
      end
      if ($urandom_range(31) == 0) begin
        wr(16'h020, INT_CAP_MISS_BIT);
        misses = 0;
      end
    end
    $display("capture triggers: %0d accepted, %0d missed", triggers, missed.sum());
    check(triggers > 100, $sformatf("%0d triggers accepted", triggers));
    check_missed(missed);
    rd(16'h03C, 32'd0);
    wr(16'h020, 32'hFFFF_FFFF);

    // An open trigger, a lone locked free segment, a disabled ring
    r = 1;
    status = '{state: CAP_IDLE, active: 4'd2, reserved: '0, closing: '0, locked: 16'h000B};
    cap_status[r] = status;
    cap_write(cap_addr(r, 2), 32'd1, 4'hF, 1'b1, '{{PULSE_MISS, 8'(r), 16'h0000}},
              "every other segment locked");
    status.locked = 16'h0009;
    cap_status[r] = status;
    cap_write(cap_addr(r, 2), 32'd1, 4'hF, 1'b0, '{{PULSE_TRIGGER, 8'(r), 16'h0000}},
              "segment 1 freed");
    status.locked = 16'hFFF0;
    cap_status[r] = status;
    cap_write(cap_addr(r, 2), 32'd1, 4'hF, 1'b0, '{{PULSE_TRIGGER, 8'(r), 16'h0000}},
              "locked bits above 2^K do not matter");
    status = '{state: CAP_CLOSING, active: 4'd0, reserved: '0, closing: 4'd3, locked: 16'h0000};
    cap_status[r] = status;
    cap_write(cap_addr(r, 2), 32'd1, 4'hF, 1'b1, '{{PULSE_MISS, 8'(r), 16'h0000}},
              "trigger while a segment is closing");
    missed[r] += 2;
    r = 4;
    cap_status[r] = '0;
    cap_write(cap_addr(r, 2), 32'd1, 4'hF, 1'b1, '{{PULSE_MISS, 8'(r), 16'h0000}},
              "disabled capture ring");
    cap_write(cap_addr(r, 2), 32'hFFFF_FFFE, 4'hF, 1'b0, none, "write without bit 0");
    cap_write(cap_addr(r, 2), 32'hFFFF_FFFF, 4'hE, 1'b0, none, "write without PSTRB[0]");
    missed[r] += 1;
    check_missed(missed);

    // The status counts in the first access cycle, not in the setup cycle
    r = 0;
    for (int in_access = 0; in_access < 2; in_access++) begin
      cap_status[r] = (in_access == 0) ? '{state: CAP_ARMED, reserved: 4'd1, default: '0} : '0;
      clear_pulses();
      fork
        wr(cap_addr(r, 2), 32'd1, 1'(in_access));
        begin
          @(posedge clk);
          #1;
          cap_status[r] = (in_access == 0) ? '0 : '{state: CAP_ARMED, reserved: 4'd1, default: '0};
        end
      join
      pulses = {};
      pulses.push_back({(in_access == 0) ? PULSE_TRIGGER : PULSE_MISS, 8'(r), 16'h0000});
      check_pulses(pulses, "trigger against the status of its first access cycle");
      missed[r] += in_access;
    end
    cap_status = '0;
    check_missed(missed);

    // ------------------------------------------------------------------------
    // CAP_FREE, CAP_STATUS and the write-only and read-only words
    // ------------------------------------------------------------------------

    repeat (300) begin
      r = $urandom_range(RINGS - 1);
      data = ($urandom_range(3) == 0) ? 32'd0 : rand32();
      strb = ($urandom_range(1) == 0) ? 4'hF : 4'($urandom);
      for (int lane = 0; lane < 4; lane++) begin
        strobe_bits[lane*8+:8] = {8{strb[lane]}};
      end
      pulses = {};
      if ((data & strobe_bits & 32'h0000_FFFF) != '0) begin
        pulses.push_back({PULSE_FREE, 8'(r), 16'(data & strobe_bits)});
      end
      cap_write(cap_addr(r, 3), data, strb, 1'b0, pulses, $sformatf("free on ring %0d", r));
    end

    for (int ring_idx = 0; ring_idx < RINGS; ring_idx++) begin
      cap_status[ring_idx] = random_status($urandom_range(1, 4), 30);
    end
    for (int ring_idx = 0; ring_idx < RINGS; ring_idx++) begin
      rd(cap_addr(ring_idx, 4), status_word(cap_status[ring_idx]));
      rd(cap_addr(ring_idx, 2), 32'd0);
      rd(cap_addr(ring_idx, 3), 32'd0);
      cap_write(cap_addr(ring_idx, 4), 32'hFFFF_FFFF, 4'hF, 1'b1, none, "CAP_STATUS write");
      cap_write(cap_addr(ring_idx, 5), 32'hFFFF_FFFF, 4'hF, 1'b1, none, "CAP_MISSED write");
      cap_write(cap_addr(ring_idx, 6), 32'hFFFF_FFFF, 4'hF, 1'b1, none, "offset 0x18 write");
      rd(cap_addr(ring_idx, 7), 32'd0, 1'b1);
    end
    cap_status = '0;
    check_missed(missed);

    // ------------------------------------------------------------------------
    // Saturation of CAP_MISSED, from a preset three below the top
    // ------------------------------------------------------------------------

    // The preset moves the counter without a pulse, so the check that it
    // holds between pulses is off for that edge
    r = 7;
    missed_preset = u_events.missed_r;
    missed_preset[r] = 32'hFFFF_FFFC;
    $assertoff(0, u_events.g_ring[7].a_missed_holds);
    force u_events.missed_r = missed_preset;
    @(posedge clk);
    #1;
    release u_events.missed_r;
    @(posedge clk);
    #1;
    $asserton(0, u_events.g_ring[7].a_missed_holds);
    missed[r] = 64'h0_FFFF_FFFC;
    repeat (6) begin
      cap_write(cap_addr(r, 2), 32'd1, 4'hF, 1'b1, '{{PULSE_MISS, 8'(r), 16'h0000}},
                "trigger near saturation");
      missed[r] = (missed[r] < 64'h0_FFFF_FFFF) ? missed[r] + 1 : missed[r];
      rd(cap_addr(r, 5), 32'(missed[r]));
    end
    check(missed[r] == 64'h0_FFFF_FFFF, "model reaches saturation");
    check_missed(missed);

    // ------------------------------------------------------------------------
    // CAP_MISS and CAP_LOCK causes and the interrupt
    // ------------------------------------------------------------------------

    wr(16'h020, 32'hFFFF_FFFF);
    rd(16'h020, 32'd0);
    wr(16'h024, INT_CAP_LOCK_BIT);
    for (int ring_idx = 0; ring_idx < RINGS; ring_idx++) begin
      @(posedge clk);
      #1;
      cap_lock[ring_idx] = 1'b1;
      @(posedge clk);
      #1;
      cap_lock[ring_idx] = 1'b0;
      idle(2);
      check(irq, $sformatf("irq after a lock on ring %0d", ring_idx));
      rd(16'h020, INT_CAP_LOCK_BIT);
      wr(16'h020, INT_CAP_LOCK_BIT);
      idle(2);
      rd(16'h020, 32'd0);
      check(!irq, "irq drops after CAP_LOCK clears");
    end
    wr(cap_addr(5, 2), 32'd1, 1'b1);
    missed[5] += 1;
    rd(16'h020, INT_CAP_MISS_BIT);
    check(!irq, "CAP_MISS masked");
    wr(16'h024, INT_CAP_MISS_BIT);
    idle(2);
    check(irq, "irq after an enabled CAP_MISS");
    wr(16'h020, INT_CAP_MISS_BIT);
    wr(16'h024, 32'd0);
    rd(16'h020, 32'd0);
    check_missed(missed);
    rd(16'h03C, 32'd0);

    // Disable every ring
    for (int ring_idx = 0; ring_idx < RINGS; ring_idx++) begin
      wr(ring_addr(ring_idx, 0), ring_ctrl[ring_idx] & ~32'd1);
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    errors          = 0;
    snapshot_pulses = 0;
    maint_starts    = 0;
    cc_done_count   = 0;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      resync_pulses[ch] = 0;
    end
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    win_busy      = '0;
    err_valid     = '0;
    err           = '0;
    init_done     = 1'b1;
    ring_prod     = '0;
    ring_cons_set = '0;
    ring_cons     = '0;
    ring_loss     = '0;
    ring_inflight = '0;
    rec_prod      = '0;
    cap_status    = '0;
    cap_lock      = '0;
    ch_expect     = '0;
    ch_class      = '0;
    maint_busy    = 1'b0;
    maint_done    = 1'b0;
    maint_kept    = '0;
    part_count    = '0;
    mem_count     = '0;
    rst_n         = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "unit";
    end
    case (test_name)
      "record_rings": test_record_rings();
      "channels": test_channels();
      "ring_port": test_ring_port();
      "capture": test_capture();
      default: begin
        test_reset_values();
        test_short_reset();
        test_unmapped();
        test_read_only();
        test_settings();
        test_bandwidth();
        test_windows_and_commit();
        test_error_log();
        test_rings();
        test_cons_refusal_delay();
        test_cons_move_race();
        test_channels_and_maint();
        test_counters();
        test_random_access();
      end
    endcase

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
