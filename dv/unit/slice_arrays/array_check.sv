// ============================================================================
// array_check.sv : slice arrays against plain array models
// ============================================================================

module array_check #(
    parameter int unsigned SETS    = 64,
    parameter int unsigned ENTRY_W = 28,
    parameter int unsigned CYCLES  = 20000
) (
    output logic done,
    output int   errors
);

  import hly_pkg::*;
  import hly_slice_pkg::*;

  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned TAG_CODE_W = ENTRY_W + secded_bits(ENTRY_W);
  localparam int unsigned ST_CODE_W = SET_STATE_W + secded_bits(SET_STATE_W);
  localparam int unsigned DATA_BITS = 576;
  localparam int unsigned ENTRIES = SETS * WAYS;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Devices
  // ==========================================================================

  logic                                    tag_en;
  logic                                    tag_we;
  logic           [SET_W-1:0]              tag_set;
  logic           [ WAYS-1:0][ENTRY_W-1:0] tag_wdata;
  logic           [ WAYS-1:0][ENTRY_W-1:0] tag_rdata;
  logic           [ WAYS-1:0]              tag_single;
  logic           [ WAYS-1:0]              tag_double;

  logic                                    st_re;
  logic           [SET_W-1:0]              st_rset;
  hly_set_state_t                          st_rdata;
  logic                                    st_single;
  logic                                    st_double;
  logic                                    st_we;
  logic           [SET_W-1:0]              st_wset;
  hly_set_state_t                          st_wdata;
  logic                                    init_done;

  logic                                    data_en;
  logic                                    data_we;
  logic           [SET_W+3:0]              data_addr;
  line_t                                   data_wdata;
  logic                                    data_rvalid;
  line_t                                   data_rdata;
  logic           [      7:0]              data_single;
  logic           [      7:0]              data_double;

  hly_slice_tag_ram #(
      .SETS   (SETS),
      .ENTRY_W(ENTRY_W)
  ) u_tag (
      .i_clk   (clk),
      .i_en    (tag_en),
      .i_we    (tag_we),
      .i_set   (tag_set),
      .i_wdata (tag_wdata),
      .o_rdata (tag_rdata),
      .o_single(tag_single),
      .o_double(tag_double)
  );

  hly_slice_state_rf #(
      .SETS(SETS)
  ) u_state (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_re       (st_re),
      .i_rset     (st_rset),
      .o_rdata    (st_rdata),
      .o_single   (st_single),
      .o_double   (st_double),
      .i_we       (st_we),
      .i_wset     (st_wset),
      .i_wdata    (st_wdata),
      .o_init_done(init_done)
  );

  hly_slice_data_ram #(
      .SETS(SETS)
  ) u_data (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_en    (data_en),
      .i_we    (data_we),
      .i_addr  (data_addr),
      .i_wdata (data_wdata),
      .o_rvalid(data_rvalid),
      .o_rdata (data_rdata),
      .o_single(data_single),
      .o_double(data_double)
  );

  // ==========================================================================
  // Models
  // ==========================================================================

  logic           [     WAYS-1:0][   ENTRY_W-1:0] tag_model   [   SETS];
  logic           [     WAYS-1:0][TAG_CODE_W-1:0] tag_flips   [   SETS];
  logic                                           tag_written [   SETS];
  hly_set_state_t                                 st_model    [   SETS];
  logic           [ST_CODE_W-1:0]                 st_flips    [   SETS];
  line_t                                          data_model  [ENTRIES];
  logic           [DATA_BITS-1:0]                 data_flips  [ENTRIES];
  logic                                           data_written[ENTRIES];

  // Expected read results, by issue cycle
  typedef struct {
    logic                         valid;
    logic [WAYS-1:0][ENTRY_W-1:0] data;
    logic [WAYS-1:0]              known;
    logic [WAYS-1:0]              single;
    logic [WAYS-1:0]              double;
  } tag_expect_t;

  typedef struct {
    logic           valid;
    hly_set_state_t data;
    logic           single;
    logic           double;
  } state_expect_t;

  typedef struct {
    logic       valid;
    logic       known;
    line_t      data;
    logic [7:0] single;
    logic [7:0] double;
  } data_expect_t;

  tag_expect_t   tag_pipe   [3];
  state_expect_t state_pipe [3];
  data_expect_t  data_pipe  [4];

  int unsigned   reads_checked;
  int unsigned   st_last_wset = 0;
  int unsigned   flips_seen;

  function automatic logic [1:0] flags_of(input int unsigned flips);
    return {flips >= 2, flips == 1};
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $error("arrays %0d sets: %s", SETS, what);
  endtask

  // ==========================================================================
  // Checks of the reads issued two or three cycles ago
  // ==========================================================================

  task automatic check_outputs();
    tag_expect_t   tag_want;
    state_expect_t state_want;
    data_expect_t  data_want;
    tag_want   = tag_pipe[2];
    state_want = state_pipe[2];
    data_want  = data_pipe[3];

    if (tag_want.valid) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        if (!tag_want.known[way]) continue;
        reads_checked++;
        if (tag_single[way] !== tag_want.single[way] || tag_double[way] !== tag_want.double[way]) begin
          fail($sformatf(
               "tag way %0d flags %b%b, expected %b%b",
               way,
               tag_double[way],
               tag_single[way],
               tag_want.double[way],
               tag_want.single[way]
               ));
        end else if (!tag_want.double[way] && tag_rdata[way] !== tag_want.data[way]) begin
          fail($sformatf("tag way %0d read %h, expected %h", way, tag_rdata[way], tag_want.data[way]
               ));
        end
      end
    end

    if (state_want.valid) begin
      reads_checked++;
      if (st_single !== state_want.single || st_double !== state_want.double) begin
        fail($sformatf(
             "state flags %b%b, expected %b%b",
             st_double,
             st_single,
             state_want.double,
             state_want.single
             ));
      end else if (!state_want.double && st_rdata !== state_want.data) begin
        fail($sformatf("state read %h, expected %h", st_rdata, state_want.data));
      end
    end

    if (data_rvalid !== data_want.valid) begin
      fail($sformatf("data o_rvalid %b, expected %b", data_rvalid, data_want.valid));
    end else if (data_want.valid && data_want.known) begin
      reads_checked++;
      if (data_single !== data_want.single || data_double !== data_want.double) begin
        fail($sformatf(
             "data flags %h/%h, expected %h/%h",
             data_double,
             data_single,
             data_want.double,
             data_want.single
             ));
      end else begin
        for (int unsigned word = 0; word < 8; word++) begin
          if (!data_want.double[word] && data_rdata[64*word+:64] !== data_want.data[64*word+:64]) begin
            fail($sformatf(
                 "data word %0d read %h, expected %h",
                 word,
                 data_rdata[64*word+:64],
                 data_want.data[64*word+:64]
                 ));
          end
        end
      end
    end else if (!data_want.valid && (data_single !== '0 || data_double !== '0)) begin
      fail("data flags without o_rvalid");
    end
  endtask

  // Element by element, oldest first, so no simulator reads a stage it has
  // already overwritten
  task automatic shift_pipes(input tag_expect_t tag_now, input state_expect_t state_now,
                             input data_expect_t data_now);
    for (int stage = 2; stage > 0; stage--) begin
      tag_pipe[stage]   = tag_pipe[stage-1];
      state_pipe[stage] = state_pipe[stage-1];
    end
    for (int stage = 3; stage > 0; stage--) data_pipe[stage] = data_pipe[stage-1];
    tag_pipe[0]   = tag_now;
    state_pipe[0] = state_now;
    data_pipe[0]  = data_now;
  endtask

  // ==========================================================================
  // Random accesses
  // ==========================================================================

  task automatic random_cycle(input logic in_init);
    tag_expect_t   tag_now;
    state_expect_t state_now;
    data_expect_t  data_now;
    int unsigned   set;
    int unsigned   way;
    int unsigned   entry;
    int unsigned   bit_idx;
    int unsigned   word;
    int unsigned   flips;
    int unsigned   st_write_set;
    logic          st_write;

    tag_now   = '{valid: 1'b0, data: '0, known: '0, single: '0, double: '0};
    state_now = '{valid: 1'b0, data: '0, single: 1'b0, double: 1'b0};
    data_now  = '{valid: 1'b0, known: 1'b0, data: '0, single: '0, double: '0};

    // Error injection on stored entries, at most two flips per code word
    if (!in_init && $urandom_range(99) < 3) begin
      set     = $urandom_range(SETS - 1);
      way     = $urandom_range(WAYS - 1);
      bit_idx = $urandom_range(TAG_CODE_W - 1);
      if (tag_written[set] && ($countones(
              tag_flips[set][way]
          ) < 2 || tag_flips[set][way][bit_idx])) begin
        u_tag.inject_flip(set, way, bit_idx);
        tag_flips[set][way][bit_idx] = ~tag_flips[set][way][bit_idx];
        flips_seen++;
      end
    end
    if (!in_init && $urandom_range(99) < 3) begin
      set     = $urandom_range(SETS - 1);
      bit_idx = $urandom_range(ST_CODE_W - 1);
      if ($countones(st_flips[set]) < 2 || st_flips[set][bit_idx]) begin
        u_state.inject_flip(set, bit_idx);
        st_flips[set][bit_idx] = ~st_flips[set][bit_idx];
        flips_seen++;
      end
    end
    if (!in_init && $urandom_range(99) < 3) begin
      set = $urandom_range(SETS - 1);
      way = $urandom_range(WAYS - 1);
      entry = set * WAYS + way;
      bit_idx = $urandom_range(DATA_BITS - 1);
      word = bit_idx < 512 ? bit_idx / 64 : (bit_idx - 512) / 8;
      flips = $countones(data_flips[entry][64*word+:64]) +
          $countones(data_flips[entry][512+8*word+:8]);
      if (data_written[entry] && (flips < 2 || data_flips[entry][bit_idx])) begin
        u_data.inject_flip(set, way, bit_idx);
        data_flips[entry][bit_idx] = ~data_flips[entry][bit_idx];
        flips_seen++;
      end
    end

    // Tag RAM: idle, whole-row write or read
    tag_en  = $urandom_range(3) != 0;
    tag_we  = $urandom_range(2) == 0;
    set     = $urandom_range(SETS - 1);
    tag_set = SET_W'(set);
    for (int unsigned way_idx = 0; way_idx < WAYS; way_idx++) begin
      tag_wdata[way_idx] = ENTRY_W'({$urandom, $urandom});
    end
    if (tag_en && tag_we) begin
      tag_model[set]   = tag_wdata;
      tag_flips[set]   = '0;
      tag_written[set] = 1'b1;
    end else if (tag_en) begin
      tag_now.valid = 1'b1;
      tag_now.data  = tag_model[set];
      for (int unsigned way_idx = 0; way_idx < WAYS; way_idx++) begin
        flips                                              = $countones(tag_flips[set][way_idx]);
        tag_now.known[way_idx]                             = tag_written[set];
        {tag_now.double[way_idx], tag_now.single[way_idx]} = flags_of(flips);
      end
    end

    // State array: independent read and write ports, writes ignored in init
    st_re   = !in_init && $urandom_range(3) != 0;
    st_rset = SET_W'($urandom_range(SETS - 1));
    if ($urandom_range(3) == 0) st_rset = SET_W'(st_last_wset);
    st_write     = $urandom_range(2) == 0;
    st_write_set = $urandom_range(SETS - 1);
    if ($urandom_range(3) == 0) st_write_set = st_rset;
    st_we    = st_write;
    st_wset  = SET_W'(st_write_set);
    st_wdata = hly_set_state_t'({$urandom, $urandom, $urandom});
    if (st_re) begin
      state_now.valid = !(st_write && st_write_set == st_rset);
      state_now.data = st_model[st_rset];
      {state_now.double, state_now.single} = flags_of($countones(st_flips[st_rset]));
    end
    if (st_write && !in_init) begin
      st_model[st_write_set] = st_wdata;
      st_flips[st_write_set] = '0;
    end
    st_last_wset = st_write_set;

    // Data RAM: idle, write or read of one line
    data_en      = $urandom_range(3) != 0;
    data_we      = $urandom_range(2) == 0;
    entry        = $urandom_range(ENTRIES - 1);
    data_addr    = (SET_W + 4)'(entry);
    for (int unsigned word = 0; word < 16; word++) data_wdata[32*word+:32] = $urandom;
    if (data_en && data_we) begin
      data_model[entry]   = data_wdata;
      data_flips[entry]   = '0;
      data_written[entry] = 1'b1;
    end else if (data_en) begin
      data_now.valid = 1'b1;
      data_now.known = data_written[entry];
      data_now.data  = data_model[entry];
      for (int unsigned word = 0; word < 8; word++) begin
        flips = $countones(data_flips[entry][64*word+:64]) +
            $countones(data_flips[entry][512+8*word+:8]);
        {data_now.double[word], data_now.single[word]} = flags_of(flips);
      end
    end

    shift_pipes(tag_now, state_now, data_now);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    int unsigned   init_cycles;
    state_expect_t state_now;
    done          = 1'b0;
    errors        = 0;
    reads_checked = 0;
    flips_seen    = 0;
    for (int unsigned set = 0; set < SETS; set++) begin
      tag_written[set] = 1'b0;
      tag_flips[set]   = '0;
      st_model[set]    = '0;
      st_flips[set]    = '0;
    end
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      data_written[entry] = 1'b0;
      data_flips[entry]   = '0;
    end
    for (int unsigned stage = 0; stage < 3; stage++) begin
      tag_pipe[stage]   = '{valid: 1'b0, data: '0, known: '0, single: '0, double: '0};
      state_pipe[stage] = '{valid: 1'b0, data: '0, single: 1'b0, double: 1'b0};
    end
    for (int unsigned stage = 0; stage < 4; stage++) begin
      data_pipe[stage] = '{valid: 1'b0, known: 1'b0, data: '0, single: '0, double: '0};
    end

    // Reset with the ports idle
    rst_n   = 1'b0;
    tag_en  = 1'b0;
    tag_we  = 1'b0;
    st_re   = 1'b0;
    st_we   = 1'b0;
    data_en = 1'b0;
    data_we = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    // Initialization walk, with writes offered that must be ignored
    init_cycles = 0;
    while (!init_done) begin
      random_cycle(1'b1);
      @(negedge clk);
      check_outputs();
      @(posedge clk);
      #1;
      init_cycles++;
      if (init_cycles > SETS + 8) begin
        fail("o_init_done not raised");
        break;
      end
    end
    if (init_cycles != SETS)
      fail($sformatf("walk took %0d cycles, expected %0d", init_cycles, SETS));

    // Random traffic
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      random_cycle(1'b0);
      @(negedge clk);
      check_outputs();
      @(posedge clk);
      #1;
      if (init_done !== 1'b1) fail("o_init_done dropped");
    end

    // Every set's state read back after the traffic
    tag_en  = 1'b0;
    data_en = 1'b0;
    st_we   = 1'b0;
    for (int unsigned set = 0; set < SETS + 2; set++) begin
      state_now = '{valid: 1'b0, data: '0, single: 1'b0, double: 1'b0};
      st_re     = set < SETS;
      if (st_re) begin
        st_rset                              = SET_W'(set);
        state_now.valid                      = 1'b1;
        state_now.data                       = st_model[set];
        {state_now.double, state_now.single} = flags_of($countones(st_flips[set]));
      end
      shift_pipes('{valid: 1'b0, data: '0, known: '0, single: '0, double: '0}, state_now,
                  '{valid: 1'b0, known: 1'b0, data: '0, single: '0, double: '0});
      @(negedge clk);
      check_outputs();
      @(posedge clk);
      #1;
    end

    $display("arrays %0d sets: %0d reads checked, %0d flips, %0d errors", SETS, reads_checked,
             flips_seen, errors);
    if (reads_checked < CYCLES) fail("too few reads checked");
    done = 1'b1;
  end

endmodule
