// ============================================================================
// hly_rf_1r1w.sv : 1R1W register file wrapper with bit mask
// ============================================================================

module hly_rf_1r1w #(
    parameter int unsigned WIDTH    = 64,
    parameter int unsigned DEPTH    = 64,
    parameter int unsigned READ_LAT = 1
) (
    input  logic                     i_clk,
    input  logic                     i_re,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata,
    input  logic [        WIDTH-1:0] i_wmask
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned FLOP_MAX = 4096;

  // ==========================================================================
  // Macro choice
  // ==========================================================================

  // Area with 2 um halo
  localparam int unsigned KINDS = 3;
  localparam int unsigned K_64X64 = 0;
  localparam int unsigned K_128X64 = 1;
  localparam int unsigned K_32X46 = 2;

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      K_64X64:  return 64;
      K_128X64: return 128;
      K_32X46:  return 32;
      default:  return 0;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      K_64X64:  return 64;
      K_128X64: return 64;
      K_32X46:  return 46;
      default:  return 0;
    endcase
  endfunction

  function automatic int unsigned macro_footprint(int unsigned kind);
    case (kind)
      K_64X64:  return 396;
      K_128X64: return 465;
      K_32X46:  return 210;
      default:  return 0;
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

  logic [WIDTH-1:0] read_data;

`ifndef SYNTHESIS
  // Flip log per tile
  int unsigned flip_addr_log[$];
  int unsigned flip_bit_log [$];
  event        flip_request;
`endif

  if (!USE_MACRO) begin : g_flops

    // ========================================================================
    // Flop array
    // ========================================================================

    logic [WIDTH-1:0] storage_r[DEPTH];
    logic [WIDTH-1:0] read_r;

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        read_r <= storage_r[i_raddr];
      end
    end

    // Plain always, because the test hook also writes the array.
    always @(posedge i_clk) begin
      if (i_we) begin
        storage_r[i_waddr] <= (storage_r[i_waddr] & ~i_wmask) | (i_wdata & i_wmask);
      end
    end

    assign read_data = read_r;

`ifndef SYNTHESIS
    int unsigned flips_done;

    always @(flip_request) begin
      while (flips_done < flip_addr_log.size()) begin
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

    logic [       ROW_W-1:0] read_row;
    logic [       ROW_W-1:0] write_row;
    logic [     MACRO_A-1:0] macro_raddr;
    logic [     MACRO_A-1:0] macro_waddr;
    logic [COLS*MACRO_W-1:0] padded_wdata;
    logic [COLS*MACRO_W-1:0] padded_wmask;
    logic [COLS*MACRO_W-1:0] tile_rdata   [ROWS];
    logic [       WIDTH-1:0] row_rdata;
    logic [       ROW_W-1:0] read_row_r;

    if (ROWS > 1) begin : g_row_select
      assign read_row  = i_raddr[ADDR_W-1:MACRO_A];
      assign write_row = i_waddr[ADDR_W-1:MACRO_A];
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    if (ADDR_W >= MACRO_A) begin : g_addr_full
      assign macro_raddr = i_raddr[MACRO_A-1:0];
      assign macro_waddr = i_waddr[MACRO_A-1:0];
    end else begin : g_addr_short
      assign macro_raddr = MACRO_A'(i_raddr);
      assign macro_waddr = MACRO_A'(i_waddr);
    end

    assign padded_wdata = (COLS * MACRO_W)'(i_wdata);
    assign padded_wmask = (COLS * MACRO_W)'(i_wmask);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_re;
      logic row_we;

      assign row_re = i_re && (read_row == ROW_W'(r));
      assign row_we = i_we && (write_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MACRO_W-1:0] wdata;
        logic [MACRO_W-1:0] wmask;
        logic [MACRO_W-1:0] rdata;

        assign wdata = padded_wdata[c*MACRO_W+:MACRO_W];
        assign wmask = padded_wmask[c*MACRO_W+:MACRO_W];
        assign tile_rdata[r][c*MACRO_W+:MACRO_W] = rdata;

        case (KIND)
          K_64X64: begin : g_macro
            fakeregfile_64x64 u_macro (
                .rclk     (i_clk),
                .wclk     (i_clk),
                .ren_in   (row_re),
                .raddr_in (macro_raddr),
                .rdata_out(rdata),
                .wen_in   (row_we),
                .waddr_in (macro_waddr),
                .wdata_in (wdata),
                .wmask_in (wmask)
            );
          end
          K_128X64: begin : g_macro
            fakeregfile_128x64 u_macro (
                .rclk     (i_clk),
                .wclk     (i_clk),
                .ren_in   (row_re),
                .raddr_in (macro_raddr),
                .rdata_out(rdata),
                .wen_in   (row_we),
                .waddr_in (macro_waddr),
                .wdata_in (wdata),
                .wmask_in (wmask)
            );
          end
          default:
          begin : g_macro
            fakeregfile_32x46 u_macro (
                .rclk     (i_clk),
                .wclk     (i_clk),
                .ren_in   (row_re),
                .raddr_in (macro_raddr),
                .rdata_out(rdata),
                .wen_in   (row_we),
                .waddr_in (macro_waddr),
                .wdata_in (wdata),
                .wmask_in (wmask)
            );
          end
        endcase

`ifndef SYNTHESIS
        int unsigned flips_done;

        always @(flip_request) begin
          while (flips_done < flip_addr_log.size()) begin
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

    // Row of the read
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        read_row_r <= read_row;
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

    assign read_data = row_rdata;

  end

  // ==========================================================================
  // Read latency
  // ==========================================================================

  // Read pipe without reset
  if (READ_LAT == 2) begin : g_lat2
    logic             read_valid_r;
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      read_valid_r <= i_re;
      if (read_valid_r) begin
        rdata_r <= read_data;
      end
    end

    assign o_rdata = rdata_r;
  end else begin : g_lat1
    assign o_rdata = read_data;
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
    ->flip_request;
  endtask

  initial begin
    assert (DEPTH >= 2 && (READ_LAT == 1 || READ_LAT == 2))
    else $fatal(1, "hly_rf_1r1w: DEPTH at least 2 and READ_LAT 1 or 2");
  end

  a_read_address_range :
  assert property (@(posedge i_clk) i_re |-> int'(i_raddr) < int'(DEPTH));

  a_write_address_range :
  assert property (@(posedge i_clk) i_we |-> int'(i_waddr) < int'(DEPTH));

  // The wrapper has no reset and its controls are unknown until the owner's first
  // reset edge. The check starts at the second edge, because disable iff reads the
  // current value.
  bit [1:0] clocked;
  always @(posedge i_clk) clocked <= {clocked[0], 1'b1};

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!clocked[1]) !$isunknown({i_re, i_we}));
`endif

endmodule
