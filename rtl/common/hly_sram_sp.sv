// ============================================================================
// hly_sram_sp.sv : single-port RAM wrapper over macros or flops
// ============================================================================

module hly_sram_sp #(
    parameter int unsigned WIDTH   = 64,
    parameter int unsigned DEPTH   = 256,
    parameter bit          CMD_REG = 1'b0  // replaces the read register
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned FLOP_MAX = 4096;

  // ==========================================================================
  // Macro choice
  // ==========================================================================

  // Area with 2 um halo
  localparam int unsigned KINDS = 7;
  localparam int unsigned K_256X256 = 0;
  localparam int unsigned K_64X256 = 1;
  localparam int unsigned K_256X128 = 2;
  localparam int unsigned K_256X64 = 3;
  localparam int unsigned K_128X64 = 4;
  localparam int unsigned K_256X32 = 5;
  localparam int unsigned K_2048X39 = 6;

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      K_256X256: return 256;
      K_64X256:  return 64;
      K_256X128: return 256;
      K_256X64:  return 256;
      K_128X64:  return 128;
      K_256X32:  return 256;
      K_2048X39: return 2048;
      default:   return 0;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      K_256X256: return 256;
      K_64X256:  return 256;
      K_256X128: return 128;
      K_256X64:  return 64;
      K_128X64:  return 64;
      K_256X32:  return 32;
      K_2048X39: return 39;
      default:   return 0;
    endcase
  endfunction

  function automatic int unsigned macro_footprint(int unsigned kind);
    case (kind)
      K_256X256: return 3278;
      K_64X256:  return 1892;
      K_256X128: return 1823;
      K_256X64:  return 953;
      K_128X64:  return 530;
      K_256X32:  return 569;
      K_2048X39: return 4151;
      default:   return 0;
    endcase
  endfunction

  function automatic int unsigned tiles(int unsigned kind);
    return ((DEPTH + macro_depth(kind) - 1) / macro_depth(kind)) *
        ((WIDTH + macro_width(kind) - 1) / macro_width(kind));
  endfunction

  // Smallest footprint, fewest macros
  function automatic int unsigned best_kind();
    int unsigned best;
    longint unsigned best_cost;
    longint unsigned cost;
    best      = 0;
    best_cost = longint'(tiles(0)) * macro_footprint(0);
    for (int unsigned kind = 1; kind < KINDS; kind++) begin
      cost = longint'(tiles(kind)) * macro_footprint(kind);
      if (cost < best_cost || (cost == best_cost && tiles(kind) < tiles(best))) begin
        best      = kind;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam bit USE_MACRO = (WIDTH * DEPTH > FLOP_MAX);
  localparam int unsigned KIND = best_kind();
  localparam int unsigned MACRO_D = macro_depth(KIND);
  localparam int unsigned MACRO_W = macro_width(KIND);
  localparam int unsigned MACRO_A = $clog2(MACRO_D);
  localparam int unsigned ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

`ifndef SYNTHESIS
  // Every flip is logged per tile. With CMD_REG a flip waits for the second falling
  // edge to meet the accesses it would meet without the command register.
  int unsigned flip_addr_log [$];
  int unsigned flip_bit_log  [$];
  int unsigned flip_due_log  [$];
  int unsigned falling_edges;
  event        flip_request;

  initial begin
    forever begin
      @(negedge i_clk);
      falling_edges++;
      ->flip_request;
    end
  end
`endif

  if (!USE_MACRO) begin : g_flops

    // ========================================================================
    // Flop array
    // ========================================================================

    logic [ WIDTH-1:0] storage_r    [DEPTH];
    logic [ WIDTH-1:0] read_r;
    logic              access_en;
    logic              access_we;
    logic [ADDR_W-1:0] access_addr;
    logic [ WIDTH-1:0] access_wdata;

    if (CMD_REG) begin : g_cmd_reg
      logic              en_r;
      logic              we_r;
      logic [ADDR_W-1:0] addr_r;
      logic [ WIDTH-1:0] wdata_r;

      // Enable copy without reset
      always_ff @(posedge i_clk) begin
        en_r <= i_en;
        if (i_en) begin
          we_r    <= i_we;
          addr_r  <= i_addr;
          wdata_r <= i_wdata;
        end
      end

      assign access_en    = en_r;
      assign access_we    = we_r;
      assign access_addr  = addr_r;
      assign access_wdata = wdata_r;
      assign o_rdata      = read_r;
    end else begin : g_cmd_direct
      logic             read_valid_r;
      logic [WIDTH-1:0] rdata_r;

      assign access_en    = i_en;
      assign access_we    = i_we;
      assign access_addr  = i_addr;
      assign access_wdata = i_wdata;
      assign o_rdata      = rdata_r;

      // Read pipe without reset
      always_ff @(posedge i_clk) begin
        read_valid_r <= i_en && !i_we;
        if (read_valid_r) begin
          rdata_r <= read_r;
        end
      end
    end

    // Plain always, because the test hook also writes the array.
    always @(posedge i_clk) begin
      if (access_en && access_we) begin
        storage_r[access_addr] <= access_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (access_en && !access_we) begin
        read_r <= storage_r[access_addr];
      end
    end

`ifndef SYNTHESIS
    int unsigned flips_done;

    always @(flip_request) begin
      while (flips_done < flip_addr_log.size() && flip_due_log[flips_done] <= falling_edges) begin
        if (flip_addr_log[flips_done] < DEPTH && flip_bit_log[flips_done] < WIDTH) begin
          storage_r[ADDR_W'(flip_addr_log[flips_done])][$clog2(WIDTH)'(flip_bit_log[flips_done])] ^= 1'b1;
        end
        flips_done++;
      end
    end
`endif

  end else begin : g_macros

    // ========================================================================
    // Macro tiles
    // ========================================================================

    logic [       ROW_W-1:0] row;
    logic [     MACRO_A-1:0] macro_addr;
    logic [COLS*MACRO_W-1:0] padded_wdata;
    logic [COLS*MACRO_W-1:0] tile_rdata   [ROWS];
    logic [       WIDTH-1:0] row_rdata;
    logic [       ROW_W-1:0] read_row_r;
    logic [       ROW_W-1:0] access_row;
    logic [COLS*MACRO_W-1:0] access_wdata;

    if (ROWS > 1) begin : g_row_select
      assign row = i_addr[ADDR_W-1:MACRO_A];
    end else begin : g_one_row
      assign row = '0;
    end

    if (ADDR_W >= MACRO_A) begin : g_addr_full
      assign macro_addr = i_addr[MACRO_A-1:0];
    end else begin : g_addr_short
      assign macro_addr = MACRO_A'(i_addr);
    end

    assign padded_wdata = (COLS * MACRO_W)'(i_wdata);

    if (CMD_REG) begin : g_wdata_reg
      logic [COLS*MACRO_W-1:0] wdata_r;
      logic [       ROW_W-1:0] row_r;

      always_ff @(posedge i_clk) begin
        if (i_en) begin
          wdata_r <= padded_wdata;
          row_r   <= row;
        end
      end

      assign access_wdata = wdata_r;
      assign access_row   = row_r;
    end else begin : g_wdata_direct
      assign access_wdata = padded_wdata;
      assign access_row   = row;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic               row_en;
      logic               row_we;
      logic [MACRO_A-1:0] row_addr;

      // Command registers per row
      if (CMD_REG) begin : g_cmd_reg
        logic               en_r;
        logic               we_r;
        logic [MACRO_A-1:0] addr_r;

        // The enable copies have no reset, because users start no access before their own
        // reset ends.
        always_ff @(posedge i_clk) begin
          en_r <= i_en && (row == ROW_W'(r));
          if (i_en) begin
            we_r   <= i_we;
            addr_r <= macro_addr;
          end
        end

        assign row_en   = en_r;
        assign row_we   = we_r;
        assign row_addr = addr_r;
      end else begin : g_cmd_direct
        assign row_en   = i_en && (row == ROW_W'(r));
        assign row_we   = i_we;
        assign row_addr = macro_addr;
      end

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MACRO_W-1:0] wdata;
        logic [MACRO_W-1:0] rdata;

        assign wdata = access_wdata[c*MACRO_W+:MACRO_W];
        assign tile_rdata[r][c*MACRO_W+:MACRO_W] = rdata;

        case (KIND)
          K_256X256: begin : g_macro
            fakeram7_256x256 u_macro (
                .clk    (i_clk),
                .ce_in  (row_en),
                .we_in  (row_we),
                .addr_in(row_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          K_64X256: begin : g_macro
            fakeram7_64x256 u_macro (
                .clk    (i_clk),
                .ce_in  (row_en),
                .we_in  (row_we),
                .addr_in(row_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          K_256X128: begin : g_macro
            fakeram_256x128 u_macro (
                .clk    (i_clk),
                .ce_in  (row_en),
                .we_in  (row_we),
                .addr_in(row_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          K_256X64: begin : g_macro
            fakeram_256x64 u_macro (
                .clk    (i_clk),
                .ce_in  (row_en),
                .we_in  (row_we),
                .addr_in(row_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          K_128X64: begin : g_macro
            fakeram7_128x64 u_macro (
                .clk    (i_clk),
                .ce_in  (row_en),
                .we_in  (row_we),
                .addr_in(row_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          K_256X32: begin : g_macro
            fakeram7_256x32 u_macro (
                .clk    (i_clk),
                .ce_in  (row_en),
                .we_in  (row_we),
                .addr_in(row_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          default:
          begin : g_macro
            fakeram7_2048x39 u_macro (
                .clk    (i_clk),
                .ce_in  (row_en),
                .we_in  (row_we),
                .addr_in(row_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
        endcase

`ifndef SYNTHESIS
        int unsigned flips_done;

        always @(flip_request) begin
          while (flips_done < flip_addr_log.size() && flip_due_log[flips_done] <= falling_edges) begin
            if (flip_addr_log[flips_done] / MACRO_D == r && flip_bit_log[flips_done] / MACRO_W == c) begin
              g_macro.u_macro.flip(MACRO_A'(flip_addr_log[flips_done] % MACRO_D), $clog2(MACRO_W
                                   )'(flip_bit_log[flips_done] % MACRO_W));
            end
            flips_done++;
          end
        end
`endif
      end
    end

    // Row select within row count
    always_comb begin
      row_rdata = tile_rdata[0][WIDTH-1:0];
      for (int unsigned r = 1; r < ROWS; r++) begin
        if (read_row_r == ROW_W'(r)) begin
          row_rdata = tile_rdata[r][WIDTH-1:0];
        end
      end
    end

    // Row select to output
    always_ff @(posedge i_clk) begin
      read_row_r <= access_row;
    end

    if (CMD_REG) begin : g_read_direct
      assign o_rdata = row_rdata;
    end else begin : g_read_reg
      logic             read_valid_r;
      logic [WIDTH-1:0] rdata_r;

      // Read pipe without reset
      always_ff @(posedge i_clk) begin
        read_valid_r <= i_en && !i_we;
        if (read_valid_r) begin
          rdata_r <= row_rdata;
        end
      end

      assign o_rdata = rdata_r;
    end

  end

  // ==========================================================================
  // Test hook and assertions
  // ==========================================================================

`ifndef SYNTHESIS
  task automatic inject_flip(input int unsigned addr, input int unsigned bit_idx);
    assert (addr < DEPTH && bit_idx < WIDTH)
    else $error("inject_flip: address %0d or bit %0d out of range", addr, bit_idx);
    flip_addr_log.push_back(addr);
    flip_bit_log.push_back(bit_idx);
    flip_due_log.push_back(falling_edges + (CMD_REG ? 2 : 0));
    ->flip_request;
  endtask

  initial begin
    assert (DEPTH >= 2 && WIDTH >= 1)
    else $fatal(1, "hly_sram_sp: DEPTH must be at least 2");
  end

  a_address_range :
  assert property (@(posedge i_clk) i_en |-> int'(i_addr) < int'(DEPTH));

  // The wrapper has no reset and its controls are unknown until the owner's first
  // reset edge. The check starts at the second edge, because disable iff reads the
  // current value.
  bit [1:0] clocked;
  always @(posedge i_clk) clocked <= {clocked[0], 1'b1};

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!clocked[1]) !$isunknown(
      i_en
  ) && (!i_en || !$isunknown(
      {i_we, i_addr}
  )));
`endif

endmodule
