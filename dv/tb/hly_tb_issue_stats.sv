// ============================================================================
// hly_tb_issue_stats.sv : slice issue wait counts by reason
// ============================================================================

`timescale 1ns / 1ps

package hly_tb_issue_stats_pkg;

  localparam int MAX_SLICES = 16;
  localparam int CLASSES = 2;
  localparam int REASONS = 9;

  localparam int R_SET = 0;
  localparam int R_SLOT = 1;
  localparam int R_MSHR = 2;
  localparam int R_WBB = 3;
  localparam int R_RSP = 4;
  localparam int R_FIX = 5;
  localparam int R_PRIO = 6;
  localparam int R_LOST = 7;
  localparam int R_OTHER = 8;

  localparam string REASON_NAME[REASONS] = '{
      "set",
      "slot",
      "mshr",
      "wbb",
      "rsp",
      "fix",
      "prio",
      "lost",
      "other"
  };
  localparam string CLASS_NAME[CLASSES] = '{"host", "stash"};

  bit     present     [MAX_SLICES];
  longint valid       [MAX_SLICES][CLASSES];
  longint waited      [MAX_SLICES][CLASSES][REASONS];
  longint valid_mark  [MAX_SLICES][CLASSES];
  longint waited_mark [MAX_SLICES][CLASSES][REASONS];
  longint cycles;
  longint cycles_mark;

  // Slice number from the instance path, or the order of registration
  function automatic int register(string path);
    int pos;
    int index;
    index = -1;
    for (pos = 0; pos + 8 <= path.len(); pos++) begin
      if (path.substr(pos, pos + 7) == "g_slice[") begin
        index = path.substr(pos + 8, path.len() - 1).atoi();
        break;
      end
    end
    if (index < 0) begin
      index = 0;
      while (index < MAX_SLICES && present[index]) index++;
    end
    if (index >= MAX_SLICES) begin
      $fatal(1, "issue stats: no room for %s", path);
    end
    present[index] = 1'b1;
    return index;
  endfunction

  function automatic void count(int slice, int cls, bit queued, int reason);
    if (queued) begin
      valid[slice][cls]++;
    end
    if (reason >= 0) begin
      waited[slice][cls][reason]++;
    end
  endfunction

  function automatic void tick();
    cycles++;
  endfunction

  // Counts since the previous report, one line per slice and class
  function automatic void report(string what);
    string  line;
    longint sum;
    longint delta;
    $display(
        "%s: issue waits over %0d cycles (cycles with a queued request, then cycles without an issue from the queue by reason)",
        what, cycles - cycles_mark);
    for (int slice = 0; slice < MAX_SLICES; slice++) begin
      if (!present[slice]) continue;
      for (int cls = 0; cls < CLASSES; cls++) begin
        sum  = 0;
        line = "";
        for (int reason = 0; reason < REASONS; reason++) begin
          delta = waited[slice][cls][reason] - waited_mark[slice][cls][reason];
          sum += delta;
          line = {line, $sformatf(" %s %0d", REASON_NAME[reason], delta)};
          waited_mark[slice][cls][reason] = waited[slice][cls][reason];
        end
        $display("%s: slice %0d %s queued %0d waited %0d:%s", what, slice, CLASS_NAME[cls],
                 valid[slice][cls] - valid_mark[slice][cls], sum, line);
        valid_mark[slice][cls] = valid[slice][cls];
      end
    end
    cycles_mark = cycles;
  endfunction

endpackage

module hly_tb_issue_stats
  import hly_tb_issue_stats_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_enable,
    input logic [CLASSES-1:0] i_valid,
    input logic [CLASSES-1:0] i_take,
    input logic [CLASSES-1:0] i_set_busy,
    input logic [CLASSES-1:0] i_slot_busy,
    input logic [CLASSES-1:0] i_mshr_short,
    input logic [CLASSES-1:0] i_wbb_short,
    input logic [CLASSES-1:0] i_rsp_short,
    input logic [CLASSES-1:0] i_fix_short,
    input logic [CLASSES-1:0] i_cand,
    input logic               i_prio
);

  int slice = -1;

  initial begin
    slice = register($sformatf("%m"));
  end

  // First reason in table order
  function automatic int reason_of(int cls);
    if (i_take[cls] || !i_valid[cls]) return -1;
    if (i_cand[cls] && i_prio) return R_PRIO;
    if (i_cand[cls] && i_take[1-cls]) return R_LOST;
    if (i_set_busy[cls]) return R_SET;
    if (i_slot_busy[cls]) return R_SLOT;
    if (i_mshr_short[cls]) return R_MSHR;
    if (i_wbb_short[cls]) return R_WBB;
    if (i_rsp_short[cls]) return R_RSP;
    if (i_fix_short[cls]) return R_FIX;
    return R_OTHER;
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n && i_enable && slice >= 0) begin
      if (slice == 0) tick();
      for (int cls = 0; cls < CLASSES; cls++) begin
        count(slice, cls, i_valid[cls], reason_of(cls));
      end
    end
  end

endmodule

// Each slice's issue stage, with the head of each queue as the request
bind hly_slice_issue hly_tb_issue_stats u_issue_stats (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_enable    (i_enable),
    .i_valid     ({i_stash_valid, i_host_valid}),
    .i_take      ({o_stash_take, o_host_take}),
    .i_set_busy  ({cand_set_busy[C_STASH], cand_set_busy[C_HOST]}),
    .i_slot_busy ({(tag_busy_r[1] || data_busy_r[4]), (tag_busy_r[1] || data_busy_r[4])}),
    .i_mshr_short({
      (!pend_ok || (stash_op.rsv_mshr && !gen_ok)),
      (!pend_ok || (host_op.rsv_mshr && !gen_ok && !host_pool_ok))
    }),
    .i_wbb_short ({(stash_op.rsv_wbb && !wbb_ok), (host_op.rsv_wbb && !wbb_ok)}),
    .i_rsp_short ({!rsp_ok, !rsp_ok}),
    .i_fix_short ({!fix_room, !fix_room}),
    .i_cand      ({cand_ok[C_STASH], cand_ok[C_HOST]}),
    .i_prio      (mshr_offer || fix_ok || fill_ok || replay_ok || (walk_ok && i_walk_aged) ||
                  (scrub_ok && i_scrub_aged))
);
