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

  // Every cycle of a slice is one of these, and a fill is also an issue
  localparam int KINDS = 4;
  localparam int K_ISSUE = 0;
  localparam int K_FILL = 1;
  localparam int K_NO_SLOT = 2;
  localparam int K_OTHER = 3;

  bit     present     [MAX_SLICES];
  longint valid       [MAX_SLICES][CLASSES];
  longint waited      [MAX_SLICES][CLASSES][REASONS];
  longint valid_mark  [MAX_SLICES][CLASSES];
  longint waited_mark [MAX_SLICES][CLASSES][REASONS];
  longint cycle_kind  [MAX_SLICES][KINDS];
  longint kind_mark   [MAX_SLICES][KINDS];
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

  function automatic void count_cycle(int slice, bit issue, bit fill, bit no_slot);
    if (issue) cycle_kind[slice][K_ISSUE]++;
    if (issue && fill) cycle_kind[slice][K_FILL]++;
    if (!issue && no_slot) cycle_kind[slice][K_NO_SLOT]++;
    if (!issue && !no_slot) cycle_kind[slice][K_OTHER]++;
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
      $display("%s: slice %0d issued %0d (fills %0d), no issue with a port slot taken %0d, other %0d",
               what, slice, cycle_kind[slice][K_ISSUE] - kind_mark[slice][K_ISSUE],
               cycle_kind[slice][K_FILL] - kind_mark[slice][K_FILL],
               cycle_kind[slice][K_NO_SLOT] - kind_mark[slice][K_NO_SLOT],
               cycle_kind[slice][K_OTHER] - kind_mark[slice][K_OTHER]);
      for (int kind = 0; kind < KINDS; kind++) kind_mark[slice][kind] = cycle_kind[slice][kind];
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
    input logic               i_prio,
    input logic               i_issue,
    input logic               i_fill,
    input logic               i_no_slot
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
      count_cycle(slice, i_issue, i_fill, i_no_slot);
      for (int cls = 0; cls < CLASSES; cls++) begin
        count(slice, cls, i_valid[cls], reason_of(cls));
      end
    end
  end

endmodule

// Each slice's issue stage. A window waits for its oldest entry's reason
// when no entry is eligible.
bind hly_slice_issue hly_tb_issue_stats u_issue_stats (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_enable    (i_enable),
    .i_valid     ({(i_stash_valid != '0), (i_host_valid != '0)}),
    .i_take      ({(o_stash_take != '0), (o_host_take != '0)}),
    .i_set_busy  ({cand_set_busy[C_STASH], cand_set_busy[C_HOST]}),
    .i_slot_busy ({(tag_busy_r[1] || data_busy_r[4]), (tag_busy_r[1] || data_busy_r[4])}),
    .i_mshr_short({
      (!pend_ok || (cand[C_STASH].rsv_mshr && !gen_ok)),
      (!pend_ok || (cand[C_HOST].rsv_mshr && !gen_ok && !(cand[C_HOST].host_pool && host_pool_ok)))
    }),
    .i_wbb_short ({(cand[C_STASH].rsv_wbb && !wbb_ok), (cand[C_HOST].rsv_wbb && !wbb_ok)}),
    .i_rsp_short ({!rsp_ok, !rsp_ok}),
    .i_fix_short ({!fix_room, !fix_room}),
    .i_cand      ({(stash_elig != '0), (host_elig != '0)}),
    .i_prio      (mshr_offer || fix_ok || fill_ok || replay_ok || (walk_ok && i_walk_aged) ||
                  (scrub_ok && i_scrub_aged)),
    .i_issue     (issue_op.valid),
    .i_fill      (issue_op.kind == KIND_FILL),
    .i_no_slot   (tag_busy_r[1] || data_busy_r[4])
);
