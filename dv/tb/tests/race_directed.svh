// ============================================================================
// race_directed.svh : directed register races beside stash traffic
// ============================================================================

// ----------------------------------------------------------------------------
// Checks after an episode
// ----------------------------------------------------------------------------

// As rt_settle, with up to 2,048 unread lines of each ring read back
task automatic rd_settle(string what, int rings);
  logic [31:0] value;
  rc_resolve(what);
  for (int ring = 0; ring < rings; ring++) begin
    reg_read(16'h400 + 16'(32 * ring), value);
    if (value[0]) st_consume(ring, 2048, what);
  end
  st_check_regs(what);
  st_check_errlog(what);
  st_errlog_clear();
endtask

// Ring 0 lines from `first` up to the visible producer, which the overwrite
// policy keeps readable
task automatic rd_check_written(longint first, string what);
  longint vis;
  longint entries;
  entries = hly_model_stash_ring(0, RING_ENTRIES);
  vis = hly_model_stash_ring(0, RING_VISIBLE) & 'hFF_FFFF;
  st_check_ring(0, int'(first), int'((vis - first + entries) % entries), what);
endtask

// ----------------------------------------------------------------------------
// Consumer write in the cycle of an overwrite move
// ----------------------------------------------------------------------------

// What an aimed consumer write met, from its PSLVERR and the ring's loss
typedef enum int {
  RD_NO_MOVE,
  RD_AFTER_MOVE,
  RD_REFUSED
} rd_outcome_e;

function automatic string rd_outcome_text(rd_outcome_e outcome);
  case (outcome)
    RD_NO_MOVE: return "taken before the move, no loss";
    RD_AFTER_MOVE: return "taken after the move";
    default: return "refused";
  endcase
endfunction

task automatic rd_ring_loss(int ring, output longint loss);
  logic [31:0] low;
  logic [31:0] high;
  logic err;
  u_apb.write(16'h800, 32'h1, err);
  u_apb.read(16'h418 + 16'(32 * ring), low, err);
  u_apb.read(16'h41C + 16'(32 * ring), high, err);
  loss = {high, low};
endtask

// One 4 KiB burst into ring 0 with less than a burst free, and a consumer
// write whose access phase is `offset` cycles after the burst's last beat.
// The write frees more than the burst needs, so taken before the move it
// saves the burst from overwriting, and taken after it the loss stands.
task automatic rd_aimed_write(int offset, output rd_outcome_e outcome, output int actual);
  hly_stash_burst burst;
  logic [31:0] cons;
  logic err;
  longint access;
  longint loss_before;
  longint loss_after;

  rt_refill(0);
  rd_ring_loss(0, loss_before);
  reg_read(16'h410, cons);
  st_poll_retired("cons move");

  burst = st_burst(0, rt_seq[0], 4096);
  rt_seq[0]++;
  st_send(burst);
  while (!burst.done) @(posedge clk);
  while (cycle < burst.t_last + offset - 3) @(posedge clk);
  rt_cons_write(0, rt_ptr_add(cons, 65 + pick(0, 15), 0), err, access);
  actual = int'(access - burst.t_last);

  rt_wait_retired();
  rd_ring_loss(0, loss_after);
  if (err) outcome = RD_REFUSED;
  else if (loss_after > loss_before) outcome = RD_AFTER_MOVE;
  else outcome = RD_NO_MOVE;
endtask

// Offset of the move from the last beat, found by writes alone. A write taken
// without loss lies before the move and one taken with loss after it, so the
// move is the one cycle between, where the write must be refused.
task automatic rd_find_move(output int move);
  int latency;
  int early = -1;
  int late = -1;
  int offset;
  int actual;
  rd_outcome_e outcome;

  move = -1;
  rt_move_latency(0, latency);
  if (latency < 0) begin
    tb_fail("cons move: no overwrite move seen after a burst into a full ring");
    return;
  end
  offset = latency < 5 ? 3 : latency - 2;
  for (int attempt = 0; attempt < 16; attempt++) begin
    rd_aimed_write(offset, outcome, actual);
    $display("cons move: search write at offset %0d %s", actual, rd_outcome_text(outcome));
    case (outcome)
      RD_REFUSED: begin
        move = actual;
        return;
      end
      RD_NO_MOVE: begin
        early = actual;
        offset = actual + 1;
      end
      default: begin
        late = actual;
        offset = actual - 1;
      end
    endcase
    if (early >= 0 && late >= 0 && late <= early + 1) begin
      tb_fail($sformatf("cons move: writes at offsets %0d and %0d both taken around the move, none refused",
                        early, late));
      return;
    end
    if (offset < 3) begin
      tb_fail("cons move: the move comes sooner than a write can be aimed");
      return;
    end
  end
  tb_fail("cons move: no refusal found in 16 writes");
endtask

task automatic test_race_cons_move();
  int rounds = 3;
  int move;
  int deltas[$] = '{-1, 0, 1};
  int actual;
  int refused = 0;
  longint start_line;
  rd_outcome_e expected;
  rd_outcome_e outcome;
  void'($value$plusargs("ROUNDS=%d", rounds));

  rt_overwrite_setup();
  rt_hosts_start();

  start_line = hly_model_stash_ring(0, RING_VISIBLE) & 'hFF_FFFF;
  rc_begin();
  rd_find_move(move);
  rt_settle_full("cons move search");
  rd_check_written(start_line, "cons move search");
  if (move < 0) begin
    rt_hosts_stop();
    return;
  end
  $display("cons move: the overwrite move is %0d cycles after the burst's last beat", move);

  // The move cycle and its two neighbours, in random order
  for (int round = 0; round < rounds; round++) begin
    start_line = hly_model_stash_ring(0, RING_VISIBLE) & 'hFF_FFFF;
    rc_begin();
    deltas.shuffle();
    foreach (deltas[k]) begin
      rd_aimed_write(move + deltas[k], outcome, actual);
      expected = deltas[k] < 0 ? RD_NO_MOVE : deltas[k] == 0 ? RD_REFUSED : RD_AFTER_MOVE;
      if (actual != move + deltas[k]) begin
        tb_fail($sformatf("cons move round %0d: write aimed at offset %0d came at %0d", round,
                          move + deltas[k], actual));
      end else if (outcome != expected) begin
        tb_fail($sformatf("cons move round %0d: write at offset %0d %s, expected %s", round, actual,
                          rd_outcome_text(outcome), rd_outcome_text(expected)));
      end
      if (outcome == RD_REFUSED) refused++;
    end
    rt_settle_full($sformatf("cons move round %0d", round));
    rd_check_written(start_line, $sformatf("cons move round %0d", round));
  end
  rt_hosts_stop();
  $display("cons move: %0d of %0d writes in the move cycle refused, %0d refusals explained by a move",
           refused, rounds, rc_racing_refusals);
  if (refused != rounds) tb_fail("cons move: a write in the move cycle was taken");
endtask

// ----------------------------------------------------------------------------
// Two error sources in one cycle
// ----------------------------------------------------------------------------

localparam logic [39:0] RD_NO_WINDOW_ADDR = 40'h00_F000_1240;

longint rd_irq_rise = -1;
bit rd_irq_watch = 1'b0;

always @(posedge clk) begin
  if (rd_irq_watch && irq && rd_irq_rise < 0) rd_irq_rise = cycle;
end

// A DECERR read on host 0. Only its cause is enabled, so o_irq follows the
// cause by one cycle.
function automatic hly_axi_txn rd_decerr();
  hly_axi_txn txn;
  txn = make_burst(1'b0, RD_NO_WINDOW_ADDR, 8'd0, 3'd5, BURST_INCR, 6'(pick(0, 7)));
  txn.model_on = 1'b0;
  host_push(0, txn);
  return txn;
endfunction

// The cycle in which the DECERR set its cause, from o_irq
task automatic rd_wait_irq(hly_axi_txn txn, string what, output longint cause_cycle);
  longint start;
  start = cycle;
  while (rd_irq_rise < 0 && cycle - start < 400) @(posedge clk);
  dt_wait_done(txn, 2_000, what);
  cause_cycle = rd_irq_rise < 0 ? -1 : rd_irq_rise - 1;
  if (cause_cycle < 0) tb_fail($sformatf("%s: no INT_CAUSE.DECERR", what));
  if (txn.done && txn.resp[0] !== 2'b11) begin
    tb_fail($sformatf("%s: read answered %0d, expected DECERR", what, txn.resp[0]));
  end
endtask

// The log registers against the model
task automatic rd_check_log(string what);
  logic [31:0] value;
  logic [15:0] regs[4] = '{16'h030, 16'h034, 16'h038, 16'h03C};
  logic err;
  wait_cycles(4);
  foreach (regs[which]) begin
    u_apb.read(regs[which], value, err);
    if (value !== 32'(hly_model_stash_errlog(which))) begin
      tb_fail($sformatf("%s: error log register 0x%03h reads 0x%08h, expected 0x%08h", what, regs[which],
                        value, hly_model_stash_errlog(which)));
    end
  end
endtask

// A refused consumer write with access phase T, and a DECERR whose cause is
// aimed at T+2+k. T+2 is the cycle in which the refusal sets its own cause.
task automatic rd_errlog_pair(int latency, int k, output int relation);
  hly_axi_txn txn;
  logic [31:0] cons;
  logic [31:0] value;
  logic err;
  longint access;
  longint cause_cycle;
  int lead;
  int predicted;
  string what;

  reg_write(16'h03C, 32'h0);
  reg_write(16'h020, 32'hFFFF_FFFF);
  reg_read(16'h410, cons);
  value = rt_ptr_add(cons, int'(hly_model_stash_ring(0, RING_ENTRIES)) - 1, 0);

  // A write called right after an edge has its access phase three cycles on
  lead = 5 + k - latency;
  rd_irq_rise  = -1;
  rd_irq_watch = 1'b1;
  txn = null;
  @(posedge clk);
  fork
    begin
      wait_cycles(lead > 0 ? lead : 0);
      txn = rd_decerr();
    end
  join_none
  wait_cycles(lead < 0 ? -lead : 0);
  u_apb.write(16'h410, value, err);
  access = apb_access_cycle();
  what = $sformatf("errlog pair, refusal in cycle %0d", access);
  predicted = hly_model_apb_write(32'h410, int'(value), 'hF, access);
  if (predicted != 1 || err !== 1'b1) begin
    tb_fail($sformatf("%s: RING_CONS write 0x%08h PSLVERR %b, model %0d", what, value, err, predicted));
  end

  // Polled by clock, because a wait on a class handle trips the coverage
  // build's scheduler before the test starts
  while (txn == null) @(posedge clk);
  rd_wait_irq(txn, what, cause_cycle);
  rd_irq_watch = 1'b0;
  relation = cause_cycle < 0 ? -99 : int'(cause_cycle - (access + 2));
  if (cause_cycle >= 0) hly_model_errlog_add(int'(ERR_DECERR), 0, longint'(RD_NO_WINDOW_ADDR), cause_cycle);
  rd_check_log($sformatf("%s, DECERR cause in cycle %0d", what, cause_cycle));
  $display("%s: DECERR cause %0d cycles from the refusal's, log keeps cause %0d", what, relation,
           hly_model_stash_errlog(0) & 'h1F);
endtask

task automatic test_race_errlog_two();
  int rounds = 3;
  int latency;
  int relation;
  int seen[int];
  longint cause_cycle;
  longint start;
  hly_axi_txn txn;
  bit bursts_sent = 1'b0;
  void'($value$plusargs("ROUNDS=%d", rounds));

  st_setup(1'b0);
  st_ring(0, ST_RING0_MB, 1, 0, 8'b0000_0011);
  for (int c = 0; c < 2; c++) begin
    rt_seq[c] = 32'(c) << 24;
    st_channel(c, rt_seq[c], 1'b1);
  end
  st_errlog_clear();
  reg_write(16'h024, 32'h1 << ERR_DECERR);
  rt_hosts_start();

  // Latency of the DECERR cause from the cycle its read is handed to host 0
  rd_irq_rise  = -1;
  rd_irq_watch = 1'b1;
  @(posedge clk);
  start = cycle;
  txn = rd_decerr();
  rd_wait_irq(txn, "errlog two latency", cause_cycle);
  rd_irq_watch = 1'b0;
  latency = int'(cause_cycle - start);
  $display("errlog two: DECERR cause set %0d cycles after its read is queued", latency);
  hly_model_errlog_add(int'(ERR_DECERR), 0, longint'(RD_NO_WINDOW_ADDR), cause_cycle);
  rd_check_log("errlog two latency");

  // Pairs around the same cycle, beside stash bursts
  fork
    begin
      rt_bursts(48, 8'b0000_0011, 4096, 4);
      bursts_sent = 1'b1;
    end
  join_none
  for (int round = 0; round < rounds; round++) begin
    for (int k = -3; k <= 3; k++) begin
      rd_errlog_pair(latency, k, relation);
      if (seen.exists(relation)) seen[relation]++;
      else seen[relation] = 1;
    end
  end
  wait (bursts_sent);
  st_wait_quiet(100_000, "errlog two");
  rt_hosts_stop();
  rc_check_records(0, hly_model_stash_count() - 1, "errlog two");
  st_consume(0, 4096, "errlog two");
  st_check_regs("errlog two");
  rd_check_log("errlog two end");
  foreach (seen[r]) begin
    $display("errlog two: %0d pairs with the DECERR cause %0d cycles from the refusal's", seen[r], r);
  end
  if (!seen.exists(0)) tb_fail("errlog two: no DECERR reached the log in the refusal's cycle");
  if (!seen.exists(-1) || !seen.exists(1)) begin
    tb_fail("errlog two: the cycles beside the refusal's were not both met");
  end
endtask

// ----------------------------------------------------------------------------
// Record ring disabled and enabled while records are written
// ----------------------------------------------------------------------------

// TREADY low from the cycle after the disabling write up to the first access
// cycle of the enabling one
longint rd_rec_off_from = -1;
longint rd_rec_off_to = -1;
int rd_rec_ready_seen = 0;

always @(posedge clk) begin
  if (rd_rec_off_from >= 0 && cycle >= rd_rec_off_from && (rd_rec_off_to < 0 || cycle <= rd_rec_off_to) &&
      stash_tready !== 1'b0) begin
    rd_rec_ready_seen++;
    if (rd_rec_ready_seen == 1) tb_fail($sformatf("TREADY %b with the record ring off since cycle %0d",
                                                  stash_tready, rd_rec_off_from - 1));
  end
end

function automatic addr_t rd_record_host(longint la);
  return {ST_REC_WIN_MB, 20'h0} + addr_t'((la << 6) - (longint'(ST_REC_MB) << 20));
endfunction

// REC_CTRL.EN cleared, the record ring moved to `base` while off, and set
// again `gap` cycles later
task automatic rd_rec_toggle(logic [19:0] base, int gap, bit poll);
  logic [31:0] ctrl;
  ctrl = 32'h1 | (32'(ST_REC_PART) << 5);
  rd_rec_off_from = -1;
  rd_rec_off_to = -1;
  reg_write(16'h500, ctrl & ~32'h1);
  rd_rec_off_from = apb_access_cycle() + 1;
  if (poll) begin
    repeat (gap / 20) begin
      st_poll_retired("record enable");
      wait_cycles(17);
    end
  end else begin
    wait_cycles(gap);
  end
  reg_write(16'h504, 32'(base));
  reg_write(16'h500, ctrl);
  rd_rec_off_to = apb_access_cycle();
endtask

// The record in slot 0 after the enable names the first burst decided
// after it, which the model needs before REC_PROD can date retirements
task automatic rd_rec_find_cut(string what);
  hly_axi_txn txn;
  logic [31:0] prod;
  logic err;
  longint start;
  int first;
  st_wait_sent(100_000, what);
  start = cycle;
  do begin
    u_apb.read(16'h50C, prod, err);
    if (prod != 0) break;
    wait_cycles(20);
  end while (cycle - start < 50_000);
  if (prod == 0) begin
    tb_fail($sformatf("%s: no record in the record ring enabled again", what));
    return;
  end
  txn = make_burst(1'b0, rd_record_host(hly_model_race_rec_slot(0)), 8'd1, 3'd5, BURST_INCR, 6'(pick(0, 7)));
  txn.model_on = 1'b0;
  host_push(st_reader, txn);
  dt_wait_done(txn, 20_000, $sformatf("%s: slot 0", what));
  if (!txn.done || txn.rdata.size() != 2) return;
  first = hly_model_race_rec_first({txn.rdata[1], txn.rdata[0]});
  if (first < 0) tb_fail($sformatf("%s: slot 0 holds no record of the episode", what));
  else $display("%s: the record ring's new slots start with burst %0d", what, rc_first + first);
endtask

task automatic test_race_record_enable();
  int rounds = 6;
  int gap;
  logic [19:0] bases[2] = '{ST_REC_MB, ST_REC_MB + 20'h1};
  string what;
  void'($value$plusargs("ROUNDS=%d", rounds));

  st_setup(1'b0);
  dt_set_window(ST_WIN_REC, win_ctrl(1'b1, 0, 1'b0, ST_REC_PART, 1'b0, 1'b0), ST_REC_WIN_MB,
                ST_REC_WIN_MB + 1, ST_REC_MB);
  commit_windows(10_000);
  st_ring(0, ST_RING0_MB, 1, pick(0, 2), 8'b0000_0011);
  st_ring(1, ST_RING1_MB, 2, pick(0, 2), 8'b0000_1100);
  for (int c = 0; c < 4; c++) begin
    rt_seq[c] = 32'(c) << 24;
    st_channel(c, rt_seq[c], 1'b1);
  end
  st_errlog_clear();
  rt_hosts_start();

  // The record ring alternates between two MiBs, so old and new slots never meet
  for (int round = 0; round < rounds; round++) begin
    what = $sformatf("record enable round %0d", round);
    gap  = pick(0, 3) == 0 ? 0 : pick(1, 300);
    rc_begin();
    fork
      rt_bursts(32, 8'b0000_1111, 4096, 6);
      begin
        rt_wait_taken(pick(1, 12));
        rd_rec_toggle(bases[(round+1)%2], gap, round % 2 == 1);
      end
    join
    rd_rec_find_cut(what);
    rd_settle(what, 2);
  end
  rt_hosts_stop();
  $display("record enable: %s", st_summary(0, hly_model_stash_count() - 1));
  $display("record enable: %0d episodes, %0d writes raced bursts", rc_episodes, rc_ambiguous);
  if (rc_ambiguous == 0) tb_fail("record enable: no write met a burst in flight");
endtask

// ----------------------------------------------------------------------------
// Window commit in the middle MiB of a ring
// ----------------------------------------------------------------------------

// Ring 0 is 3 MiB in window 5. Window 2 sits over its middle MiB only, and
// window 6 reads the ring's lines at the ring window's translation.
localparam int RD_WIN_MID = 2;
localparam int RD_WIN_RING = 5;
localparam int RD_WIN_ALIAS = 6;
localparam logic [19:0] RD_RING_MB = 20'h030;
localparam logic [19:0] RD_ALIAS_MB = 20'h040;
localparam logic [19:0] RD_RING_REMAP = 20'h130;
localparam int RD_RING_MIBS = 3;

typedef struct {
  bit cacheable;
  logic [19:0] base;
  logic [19:0] remap;
  bit enable;
} rd_mid_t;

// Appear, remap, go non-cacheable (the commit cleans before its swap), move
// away, come back and go
function automatic rd_mid_t rd_mid_setting(int round);
  rd_mid_t mid;
  mid.enable = 1'b1;
  mid.cacheable = 1'b1;
  mid.base = RD_RING_MB + 1;
  case (round % 6)
    0: mid.remap = 20'h150;
    1: mid.remap = 20'h158;
    2: begin
      mid.cacheable = 1'b0;
      mid.remap = 20'h170;
    end
    3: begin
      mid.base  = RD_RING_MB + 6;
      mid.remap = 20'h158;
    end
    4: mid.remap = 20'h160;
    default: mid.enable = 1'b0;
  endcase
  return mid;
endfunction

// Commit, counting the records that retire while it is pending
task automatic rd_commit_counting(output int retired, output longint pending);
  logic [31:0] status;
  logic [31:0] prod;
  logic [31:0] first;
  logic err;
  longint start;
  reg_write(16'h00C, 32'h1);
  start = cycle;
  u_apb.read(16'h50C, first, err);
  retired = 0;
  do begin
    reg_read(16'h008, status);
    u_apb.read(16'h50C, prod, err);
    if (status[1]) retired = int'(prod[23:0] - first[23:0]);
    if (cycle - start > 50_000) begin
      tb_fail("window mid: commit still pending after 50000 cycles");
      break;
    end
  end while (status[1]);
  pending = cycle - start;
  hly_model_commit_done();
endtask

// Ring lines [first, first+count) read through the alias window
task automatic rd_check_alias(int first, int count, string what);
  hly_axi_txn txn;
  int line;
  int run;
  line = first;
  while (count > 0) begin
    line = int'(longint'(line) % hly_model_stash_ring(0, RING_ENTRIES));
    run  = 64 - line % 64;
    if (run > count) run = count;
    st_read({RD_ALIAS_MB, 20'h0} + addr_t'(64 * line), run, $sformatf("%s: alias line %0d", what, line), txn);
    line += run;
    count -= run;
  end
endtask

task automatic test_race_window_mid();
  int rounds = 6;
  int fill = 250;
  int retired;
  int moving = 0;
  longint pending;
  longint produced;
  longint reached;
  longint entries;
  rd_mid_t mid;
  logic [31:0] mid_ctrl;
  string what;
  void'($value$plusargs("ROUNDS=%d", rounds));
  void'($value$plusargs("FILL=%d", fill));

  st_setup(1'b0);
  dt_set_window(RD_WIN_MID, 32'h0, 20'h0, 20'h0, 20'h0);
  dt_set_window(RD_WIN_RING, st_ring_win_ctrl(0, 1'b0, ST_RING_PART), RD_RING_MB,
                RD_RING_MB + RD_RING_MIBS - 1, RD_RING_REMAP);
  dt_set_window(RD_WIN_ALIAS, win_ctrl(1'b1, 0, 1'b0, ST_RING_PART, 1'b0, 1'b0), RD_ALIAS_MB,
                RD_ALIAS_MB + RD_RING_MIBS - 1, RD_RING_REMAP);
  commit_windows(10_000);
  st_ring(0, RD_RING_MB, RD_RING_MIBS, 0, 8'b0000_1111);
  for (int c = 0; c < 4; c++) begin
    rt_seq[c] = 32'(c) << 24;
    st_channel(c, rt_seq[c], 1'b1);
  end
  st_errlog_clear();
  rt_hosts_start();

  // The producer brought close to the middle MiB
  for (int i = 0; i < fill; i++) begin
    st_send(st_burst(i % 4, rt_seq[i%4], 4096));
    rt_seq[i%4]++;
    while (u_stash.pending() > 6) @(posedge clk);
  end
  st_wait_quiet(400_000, "window mid fill");
  rc_check_records(0, hly_model_stash_count() - 1, "window mid fill");
  st_consume(0, 256, "window mid fill");
  $display("window mid: producer at line %0d of %0d before the commits",
           hly_model_stash_ring(0, RING_VISIBLE) & 'hFF_FFFF, hly_model_stash_ring(0, RING_ENTRIES));

  // One commit of the middle window per episode, with bursts crossing into it
  for (int round = 0; round < rounds; round++) begin
    what = $sformatf("window mid round %0d", round);
    mid = rd_mid_setting(round);
    produced = hly_model_stash_ring(0, RING_VISIBLE) & 'hFF_FFFF;
    rc_begin();
    fork
      rt_bursts(16, 8'b0000_1111, 4096, 6);
      begin
        rt_wait_taken(pick(1, 4));
        mid_ctrl = mid.enable ? win_ctrl(mid.cacheable, 0, 1'b0, 0, 1'b0, 1'b0) : 32'h0;
        dt_set_window(RD_WIN_MID, mid_ctrl, mid.base, mid.base, mid.remap);
        rd_commit_counting(retired, pending);
        $display("%s: commit pending %0d cycles, %0d records retired meanwhile", what, pending, retired);
        if (!mid.cacheable && u_stash.pending() != 0) begin
          moving++;
          if (retired == 0) begin
            tb_fail($sformatf("%s: no record retired in %0d cycles of a pending commit", what, pending));
          end
        end
      end
    join
    rd_settle(what, 1);

    // Every line of the episode, at the ring window's translation
    reached = hly_model_stash_ring(0, RING_VISIBLE) & 'hFF_FFFF;
    entries = hly_model_stash_ring(0, RING_ENTRIES);
    rd_check_alias(int'(produced), int'((reached - produced + entries) % entries), what);
  end
  rt_hosts_stop();
  $display("window mid: %s", st_summary(0, hly_model_stash_count() - 1));
  $display("window mid: %0d episodes, %0d writes raced bursts, %0d non-cacheable commits beside bursts",
           rc_episodes, rc_ambiguous, moving);
  if (rc_ambiguous == 0) tb_fail("window mid: no commit met a burst in flight");
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------

initial begin
  if (test_selected("race_cons_move")) begin
    wait_ready();
    test_race_cons_move();
    st_finish_report();
    finish_test();
  end
end

initial begin
  if (test_selected("race_errlog_two")) begin
    wait_ready();
    test_race_errlog_two();
    st_finish_report();
    finish_test();
  end
end

initial begin
  if (test_selected("race_record_enable")) begin
    wait_ready();
    test_race_record_enable();
    st_finish_report();
    finish_test();
  end
end

initial begin
  if (test_selected("race_window_mid")) begin
    wait_ready();
    test_race_window_mid();
    st_finish_report();
    finish_test();
  end
end
