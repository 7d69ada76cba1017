// ============================================================================
// hly_tb_grants.sv : ring decision grants of each stash port
// ============================================================================

package hly_tb_grants_pkg;

  import hly_pkg::*;

  // Counted while `counting` is set
  bit     counting = 1'b0;
  longint grants      [STASH_PORTS];
  longint first       [STASH_PORTS];
  longint last        [STASH_PORTS];
  longint widest      [STASH_PORTS];
  longint late        [STASH_PORTS];
  longint slow        [STASH_PORTS];
  longint oldest      [STASH_PORTS];

  function automatic void start();
    for (int p = 0; p < STASH_PORTS; p++) begin
      grants[p] = 0;
      first[p]  = -1;
      last[p]   = -1;
      widest[p] = 0;
      late[p]   = 0;
      slow[p]   = 0;
      oldest[p] = 0;
    end
    counting = 1'b1;
  endfunction

endpackage

module hly_tb_grants
  import hly_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic [STASH_PORTS-1:0] i_space_valid,
    input logic [STASH_PORTS-1:0] i_space_ready
);

  import hly_tb_grants_pkg::*;

  longint cycle = 0;
  int     age   [STASH_PORTS];

  // Spacing of each grant from the port's previous one. A grant more than
  // two cycles after the last is late. A request taken in its second cycle
  // is granted in its third, and one granted later than that is slow.
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    for (int p = 0; p < STASH_PORTS; p++) begin
      age[p] <= (i_space_valid[p] && !i_space_ready[p]) ? age[p] + 1 : 0;
    end
    if (i_rst_n && counting) begin
      for (int p = 0; p < STASH_PORTS; p++) begin
        if (i_space_valid[p] && i_space_ready[p]) begin
          if (age[p] > 2) slow[p]++;
          if (age[p] + 1 > oldest[p]) oldest[p] = age[p] + 1;
          if (last[p] >= 0 && cycle - last[p] > widest[p]) widest[p] = cycle - last[p];
          if (last[p] >= 0 && cycle - last[p] > 2) late[p]++;
          if (first[p] < 0) first[p] = cycle;
          last[p] = cycle;
          grants[p]++;
        end
      end
    end
  end

endmodule

bind hly_ring_mgr hly_tb_grants u_tb_grants (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_space_valid(i_space_valid),
    .i_space_ready(o_space_ready)
);
