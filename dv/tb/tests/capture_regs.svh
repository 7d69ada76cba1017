// ============================================================================
// capture_regs.svh : capture settings, triggers, races and reset
// ============================================================================

// ----------------------------------------------------------------------------
// Registers and constants
// ----------------------------------------------------------------------------

localparam logic [15:0] CR_CTRL = 16'h00;
localparam logic [15:0] CR_POST = 16'h04;
localparam logic [15:0] CR_TRIGGER = 16'h08;
localparam logic [15:0] CR_FREE = 16'h0C;
localparam logic [15:0] CR_STATUS = 16'h10;
localparam logic [15:0] CR_MISSED = 16'h14;

localparam int CR_IDLE = 0;
localparam int CR_ARMED = 1;
localparam int CR_POST_PHASE = 2;
localparam int CR_CLOSING = 3;

localparam int CR_CAP_MISS = 21;
localparam int CR_CAP_LOCK = 22;
localparam int CR_POLICY = 3;
localparam int CR_LINES_PER_MB = 16384;

// The beat and APB cycle counts are taken at the clock edge from two
// processes, so the bound on the trigger burst allows two cycles of slack
localparam longint CR_SLACK = 2;

localparam int CR_EV_ENABLE = 0;
localparam int CR_EV_TRIGGER = 1;
localparam int CR_EV_FREE = 2;

function automatic logic [15:0] cr_cap(int ring, logic [15:0] offset);
  return 16'h300 + 16'(32 * ring) + offset;
endfunction

function automatic logic [15:0] cr_ring_reg(int ring, logic [15:0] offset);
  return 16'h400 + 16'(32 * ring) + offset;
endfunction

function automatic logic [31:0] cr_status_word(int state, int active, int reserved, int closing,
                                               int locked);
  return 32'(locked & 16'hFFFF) | (32'(active) << 16) | (32'(reserved) << 20) |
      (32'(closing) << 24) | (32'(state) << 28);
endfunction

function automatic string cr_status_text(logic [31:0] status);
  return $sformatf("STATE %0d ACTIVE %0d RESERVED %0d CLOSING %0d LOCKED 0x%04h", status[29:28],
                   status[19:16], status[23:20], status[27:24], status[15:0]);
endfunction

// ----------------------------------------------------------------------------
// Test state
// ----------------------------------------------------------------------------

// Port, ring and capture settings under test
int cr_port = 0;
int cr_ring = 0;
int cr_size = 1;
int cr_log2 = 2;
int cr_post = 200;
int cr_lines = 4096;
logic [31:0] cr_seq = 32'h0;

// Refused triggers of each ring, and causes owed since the last clear
int cr_missed[RINGS];
bit cr_miss_owed = 1'b0;
int cr_lock_mark = 0;
bit cr_lock_unknown = 1'b0;

// Bursts sent, records read back, and the first burst of the check
hly_stash_burst cr_sent[$];
bit [511:0] cr_records[int];
int cr_first = 0;
int cr_rec_base = 0;
int cr_model_next = 0;

// Ring enables, accepted triggers and frees, placed in the port's burst
// order. A trigger's pos is the first burst that may take it, and its value
// is CAP_POST. An enable's value is the first burst known to retire after it.
typedef struct {
  int     kind;
  int     pos;
  longint at;
  int     value;
} cr_event_t;

cr_event_t cr_events[$];

// Expectations from the records
int cr_exp_state = 0;
int cr_exp_active = 0;
int cr_exp_reserved = 0;
int cr_exp_locked = 0;
int cr_exp_prod = 0;
bit cr_exp_wrap = 1'b0;
int cr_exp_locks = 0;
int cr_exp_triggers = 0;
int cr_exp_unfired = 0;
int cr_flags_seen = 0;

// First APB setup after a reset
bit cr_psel_watch = 1'b0;
longint cr_psel_first = -1;

always @(posedge clk) begin
  if (cr_psel_watch && rst_n && apb_psel && cr_psel_first < 0) cr_psel_first = cycle;
end

// ----------------------------------------------------------------------------
// Register access
// ----------------------------------------------------------------------------

// Every write also goes to the model, which checks the PSLVERR it predicts
task automatic cr_write(logic [15:0] addr, logic [31:0] data, output logic err,
                        input logic [3:0] strb = 4'hF);
  int predicted;
  u_apb.write_strb(addr, data, strb, err);
  predicted = hly_model_apb_write(int'(addr), int'(data), int'(strb), apb_access_cycle());
  if (predicted == -2) hly_model_apb_result(int'(addr), int'(data), int'(strb), int'(err));
  if (predicted >= 0 && err !== 1'(predicted)) begin
    tb_fail($sformatf("APB write 0x%04h = 0x%08h: PSLVERR %b, model expects %0d", addr, data, err,
                      predicted));
  end
endtask

task automatic cr_write_expect(logic [15:0] addr, logic [31:0] data, logic expect_err,
                               string what, input logic [3:0] strb = 4'hF);
  logic err;
  cr_write(addr, data, err, strb);
  if (err !== expect_err) begin
    tb_fail($sformatf("%s: write 0x%08h to 0x%04h (strobes %b) answered PSLVERR %b, expected %b",
                      what, data, addr, strb, err, expect_err));
  end
endtask

// A read while bursts are in flight, which the model is not asked about
task automatic cr_read(logic [15:0] addr, output logic [31:0] data);
  logic err;
  u_apb.read(addr, data, err);
  if (err !== 1'b0) tb_fail($sformatf("APB read 0x%04h answered PSLVERR", addr));
endtask

task automatic cr_expect(logic [15:0] addr, logic [31:0] mask, logic [31:0] expected, string what);
  logic [31:0] data;
  reg_read(addr, data);
  if ((data & mask) !== (expected & mask)) begin
    tb_fail($sformatf("%s: 0x%04h reads 0x%08h, expected 0x%08h under mask 0x%08h", what, addr,
                      data, expected, mask));
  end
endtask

task automatic cr_expect_status(int ring, logic [31:0] expected, string what);
  logic [31:0] data;
  reg_read(cr_cap(ring, CR_STATUS), data);
  if (data !== expected) begin
    tb_fail($sformatf("%s: CAP_STATUS[%0d] reads %s, expected %s", what, ring, cr_status_text(data),
                      cr_status_text(expected)));
  end
endtask

task automatic cr_expect_missed(int ring, string what);
  cr_expect(cr_cap(ring, CR_MISSED), 32'hFFFF_FFFF, 32'(cr_missed[ring]), {what, ", CAP_MISSED"});
endtask

task automatic cr_expect_cause(int bit_index, bit value, string what);
  logic [31:0] data;
  reg_read(16'h020, data);
  if (data[bit_index] !== value) begin
    tb_fail($sformatf("%s: INT_CAUSE 0x%08h, bit %0d expected %b", what, data, bit_index, value));
  end
endtask

task automatic cr_clear_causes();
  reg_write(16'h020, (32'h1 << CR_CAP_MISS) | (32'h1 << CR_CAP_LOCK));
  cr_miss_owed = 1'b0;
  cr_lock_mark = cr_exp_locks;
endtask

// Burst index of the next burst pushed to the port
function automatic int cr_next_index();
  return hly_model_stash_port_count(cr_port) + int'(st_port_pending(cr_port));
endfunction

// Bursts of the port whose records REC_PROD counts
task automatic cr_retired(output int count);
  logic [31:0] value;
  cr_read(st_rec_regs(cr_port) + 16'h0C, value);
  count = cr_rec_base + int'(value[23:0]);
endtask

task automatic cr_wait_state(int state, longint limit, string what, output logic [31:0] status);
  longint start;
  start = cycle;
  forever begin
    cr_read(cr_cap(cr_ring, CR_STATUS), status);
    if (int'(status[29:28]) == state) return;
    if (cycle - start > limit) begin
      tb_fail($sformatf("%s: STATE %0d not seen in %0d cycles, last %s", what, state, limit,
                        cr_status_text(status)));
      return;
    end
  end
endtask

task automatic cr_wait_commit(longint limit, string what);
  logic [31:0] status;
  longint start;
  start = cycle;
  do begin
    cr_read(16'h008, status);
    if (cycle - start > limit) begin
      tb_fail($sformatf("%s: commit still pending after %0d cycles", what, limit));
      break;
    end
  end while (status[1]);
  hly_model_commit_done();
endtask

// ----------------------------------------------------------------------------
// Set-up and traffic
// ----------------------------------------------------------------------------

function automatic logic [31:0] cr_ctrl_word(bit enable, int policy = CR_POLICY);
  return 32'(enable) | (32'(policy) << 1) | (32'(cr_port) << 3) | (32'h1 << 8);
endfunction

// Ring r of port r, channel 0 of the port mapped, capture settings written
// while the ring is disabled
task automatic cr_setup(int port, int log2, int post);
  logic [19:0] base;
  cr_port  = port;
  cr_ring  = port;
  cr_size  = port + 1;
  cr_log2  = log2;
  cr_post  = post;
  cr_lines = (cr_size * CR_LINES_PER_MB) >> log2;
  base     = (port == 0) ? ST_RING0_MB : ST_RING1_MB;
  st_setup_port(port, 1'b0);
  st_channel(st_port_channel(port, 0), 32'h0, 1'b1);
  cr_write_expect(cr_ring_reg(cr_ring, 16'h04), 32'(base), 1'b0, "RING_BASE");
  cr_write_expect(cr_ring_reg(cr_ring, 16'h08), 32'(cr_size), 1'b0, "RING_SIZE");
  cr_write_expect(cr_cap(cr_ring, CR_CTRL), 32'(log2), 1'b0, "CAP_CTRL");
  cr_write_expect(cr_cap(cr_ring, CR_POST), 32'(post), 1'b0, "CAP_POST");
  st_ring_base[cr_ring] = base;
  cr_rec_base = hly_model_stash_port_count(port);
  cr_first = cr_next_index();
  cr_model_next = cr_first;
  $display("capture: port %0d ring %0d, %0d MiB in %0d segments of %0d lines, CAP_POST %0d", port,
           cr_ring, cr_size, 1 << log2, cr_lines, post);
endtask

task automatic cr_enable(string what);
  int next;
  cr_write_expect(cr_ring_reg(cr_ring, 16'h00), cr_ctrl_word(1'b1), 1'b0, {what, ", enable"});
  next = cr_next_index();
  cr_events.push_back('{CR_EV_ENABLE, next, apb_access_cycle(), next});
endtask

task automatic cr_disable(string what);
  cr_write_expect(cr_ring_reg(cr_ring, 16'h00), cr_ctrl_word(1'b0), 1'b0, {what, ", disable"});
endtask

task automatic cr_send(int count, int bytes = 4096);
  hly_stash_burst burst;
  for (int i = 0; i < count; i++) begin
    burst = st_burst(0, cr_seq, bytes);
    cr_seq++;
    cr_sent.push_back(burst);
    st_port_send(cr_port, burst);
  end
endtask

// A trigger write. REC_PROD is read just before it, because no burst that
// it counts can take the trigger.
task automatic cr_trigger(bit accept, string what);
  logic err;
  int lo;
  cr_retired(lo);
  cr_write(cr_cap(cr_ring, CR_TRIGGER), 32'h1, err);
  if (accept) begin
    if (err !== 1'b0) tb_fail($sformatf("%s: trigger answered PSLVERR", what));
    cr_events.push_back('{CR_EV_TRIGGER, lo, apb_access_cycle(), cr_post});
  end else begin
    if (err !== 1'b1) tb_fail($sformatf("%s: trigger accepted, a refusal expected", what));
    cr_refused(what);
  end
endtask

// Every transfer after a refused trigger sees the count and the cause. The
// count saturates at 0xFFFFFFFF, which no simulation reaches, so only its
// steps are checked.
task automatic cr_refused(string what);
  cr_missed[cr_ring]++;
  cr_miss_owed = 1'b1;
  cr_expect_missed(cr_ring, {what, ", refused trigger"});
  cr_expect_cause(CR_CAP_MISS, 1'b1, {what, ", refused trigger"});
endtask

task automatic cr_free(int mask, string what);
  int lo;
  cr_retired(lo);
  cr_write_expect(cr_cap(cr_ring, CR_FREE), 32'(mask), 1'b0, {what, ", CAP_FREE"});
  cr_events.push_back('{CR_EV_FREE, lo, apb_access_cycle(), mask});
endtask

// ----------------------------------------------------------------------------
// Records against the specification
// ----------------------------------------------------------------------------

task automatic cr_record(int index, output bit [511:0] rec);
  hly_axi_txn txn;
  if (cr_records.exists(index)) begin
    rec = cr_records[index];
    return;
  end
  st_read(st_record_addr(cr_port, index), 1, $sformatf("capture record %0d", index), txn);
  if (!txn.done || txn.rdata.size() != 2) begin
    tb_fail($sformatf("capture record %0d not read back", index));
    rec = '0;
    return;
  end
  rec = {txn.rdata[1], txn.rdata[0]};
  cr_records[index] = rec;
endtask

// First free segment after the active one, or -1
function automatic int cr_free_after(int active, int locked);
  int segment;
  for (int step = 1; step < (1 << cr_log2); step++) begin
    segment = (active + step) % (1 << cr_log2);
    if (!locked[segment]) return segment;
  end
  return -1;
endfunction

// An end burst granted before an enable and retired after it locks nothing
function automatic bit cr_retires_after_enable(int index);
  foreach (cr_events[k]) begin
    if (cr_events[k].kind == CR_EV_ENABLE && cr_events[k].value <= index && index < cr_events[k].pos)
      return 1'b1;
  end
  return 1'b0;
endfunction

// The capture state replayed over the records of the port's bursts in burst
// order: segment, offset and flags of every record, then the state, the
// locked mask and RING_PROD that the quiet ring must show
task automatic cr_replay(string what);
  longint last_beat[int];
  bit [511:0] rec;
  logic [31:0] info;
  logic [31:0] word10;
  logic [31:0] expected10;
  int last;
  int event_index;
  int active;
  int rel;
  int reserved;
  int state;
  int count;
  int locked;
  int prod_segment;
  int prod_rel;
  bit wrap;
  int lines;
  int offset;
  bit stored;
  bit trigger;
  bit end_burst;
  longint trigger_at;
  int post;
  int wrong;

  foreach (cr_sent[i]) if (cr_sent[i].index >= 0) last_beat[cr_sent[i].index] = cr_sent[i].t_last;
  last = hly_model_stash_port_count(cr_port) - 1;
  active = 0;
  rel = 0;
  reserved = 0;
  state = CR_IDLE;
  count = 0;
  locked = 0;
  prod_segment = 0;
  prod_rel = 0;
  wrap = 1'b0;
  trigger_at = 0;
  post = 0;
  event_index = 0;
  wrong = 0;
  cr_exp_locks = 0;
  cr_exp_triggers = 0;
  cr_exp_unfired = 0;
  cr_flags_seen = 0;

  for (int index = cr_first; index <= last + 1; index++) begin
    // Events placed before this burst
    while (event_index < cr_events.size() &&
           (cr_events[event_index].pos <= index || index > last)) begin
      case (cr_events[event_index].kind)
        CR_EV_ENABLE: begin
          // An armed trigger closed here never gets its flag
          if (state == CR_ARMED) cr_exp_unfired++;
          active = 0;
          rel = 0;
          state = CR_IDLE;
          locked = 0;
          prod_segment = 0;
          prod_rel = 0;
          wrap = 1'b0;
        end
        CR_EV_TRIGGER: begin
          reserved = cr_free_after(active, locked);
          if (state != CR_IDLE || reserved < 0) begin
            tb_fail($sformatf("%s: trigger at %0d accepted with STATE %0d and locked 0x%04h", what,
                              cr_events[event_index].at, state, locked));
          end
          state = CR_ARMED;
          trigger_at = cr_events[event_index].at;
          post = cr_events[event_index].value;
          cr_exp_triggers++;
        end
        default: locked &= ~cr_events[event_index].value;
      endcase
      event_index++;
    end
    if (index > last) break;

    cr_record(index, rec);
    info   = rec[63:32];
    word10 = rec[351:320];
    stored = info[6:4] <= 3'd1 && info[15:8] == 8'd0 && int'(info[18:16]) == cr_ring;
    if (!stored) begin
      if (word10 !== 32'h0) begin
        wrong++;
        tb_fail($sformatf("%s: burst %0d not stored in the capture ring has word 10 0x%08h", what,
                          index, word10));
      end
      continue;
    end
    lines = int'(rec[159:128]) / 64;

    // The first burst stored with its last beat after the trigger cycle
    // takes the trigger at the latest
    trigger = 1'b0;
    end_burst = 1'b0;
    if (state == CR_ARMED) begin
      if (word10[8]) begin
        trigger = 1'b1;
      end else if (last_beat.exists(index) && last_beat[index] > trigger_at + CR_SLACK) begin
        wrong++;
        tb_fail($sformatf(
                "%s: burst %0d, last beat at %0d, is the first stored after the trigger at %0d and has no trigger flag",
                what, index, last_beat[index], trigger_at));
        trigger = 1'b1;
      end
    end
    if (trigger) begin
      state = CR_POST_PHASE;
      count = 0;
    end
    if (state == CR_POST_PHASE) begin
      count += lines;
      end_burst = count >= post;
    end
    if (word10[8]) cr_flags_seen++;

    expected10 = 32'(active) | (32'(trigger) << 8) | (32'(end_burst) << 9);
    offset = active * cr_lines + rel;
    if (word10 !== expected10 || rec[255:224] !== 32'(offset)) begin
      wrong++;
      if (wrong <= 8) begin
        tb_fail($sformatf(
                "%s: burst %0d of %0d lines: word 10 0x%08h offset %0d, expected 0x%08h offset %0d (%0d post-trigger lines)",
                what, index, lines, word10, rec[255:224], expected10, offset, count));
      end
    end

    // RING_PROD moves to a new segment's first line, or on within its own
    if (prod_segment != active) begin
      prod_segment = active;
      prod_rel = lines;
    end else begin
      prod_rel += lines;
      if (prod_rel >= cr_lines) begin
        prod_rel -= cr_lines;
        wrap = !wrap;
      end
    end
    rel = (rel + lines) % cr_lines;

    if (end_burst) begin
      if (!cr_retires_after_enable(index)) begin
        locked |= 1 << active;
        cr_exp_locks++;
      end
      active = reserved;
      rel = 0;
      state = CR_IDLE;
    end
  end

  cr_exp_state = state;
  cr_exp_active = active;
  cr_exp_reserved = (state == CR_ARMED || state == CR_POST_PHASE) ? reserved : 0;
  cr_exp_locked = locked;
  cr_exp_prod = prod_segment * cr_lines + prod_rel;
  cr_exp_wrap = wrap;
  $display("%s: bursts %0d to %0d replayed, %0d triggers accepted, %0d closed armed, %0d trigger flags, %0d locks, %0d differ",
           what, cr_first, last, cr_exp_triggers, cr_exp_unfired, cr_flags_seen, cr_exp_locks, wrong);
endtask

// The records not yet seen by the model, in burst order. The model learns
// from their trigger flags which burst took a trigger written during
// traffic, and it predicts CAP_STATUS and CAP_MISSED only once it knows.
task automatic cr_model_records(string what);
  bit [511:0] rec;
  int last;
  int verdict;
  last = hly_model_stash_port_count(cr_port) - 1;
  for (int index = cr_model_next; index <= last; index++) begin
    cr_record(index, rec);
    verdict = hly_model_cap_seen(cr_port, index, rec);
    if (verdict == 1) tb_fail($sformatf("%s: record %0d, %s", what, index, hly_model_msg()));
  end
  cr_model_next = last + 1;
  if (hly_model_cap_ring(cr_ring, CAPF_UNRESOLVED) != 0) begin
    tb_fail($sformatf("%s: the model cannot place the open trigger after every record", what));
  end
  if (hly_model_cap_ring(cr_ring, CAPF_UNSETTLED) != 0) begin
    tb_fail($sformatf("%s: %0d bursts of the ring unsettled in the model on a quiet port", what,
                      hly_model_cap_ring(cr_ring, CAPF_UNSETTLED)));
  end
endtask

// Quiet port, then the records, CAP_STATUS, RING_PROD, CAP_MISSED and both
// causes against the replay. The causes are cleared afterwards.
task automatic cr_checkpoint(string what);
  logic [31:0] cause;
  logic [31:0] status;
  st_port_wait_quiet(cr_port, 200_000, what);
  cr_replay(what);
  cr_model_records(what);
  cr_expect_status(cr_ring, cr_status_word(cr_exp_state, cr_exp_active, cr_exp_reserved, 0,
                                           cr_exp_locked), what);
  cr_read(cr_cap(cr_ring, CR_STATUS), status);
  if (hly_model_cap_status_seen(cr_ring, int'(status)) != 0) tb_fail({what, ": ", hly_model_msg()});
  cr_expect(cr_ring_reg(cr_ring, 16'h0C), 32'h80FF_FFFF, {cr_exp_wrap, 7'h0, 24'(cr_exp_prod)}, {
            what, ", RING_PROD"});
  cr_expect_missed(cr_ring, what);
  if (cr_flags_seen != cr_exp_triggers - cr_exp_unfired - int'(cr_exp_state == CR_ARMED)) begin
    tb_fail($sformatf("%s: %0d trigger flags for %0d accepted triggers, %0d closed armed, STATE %0d",
                      what, cr_flags_seen, cr_exp_triggers, cr_exp_unfired, cr_exp_state));
  end
  reg_read(16'h020, cause);
  if (cause[CR_CAP_MISS] !== cr_miss_owed) begin
    tb_fail($sformatf("%s: INT_CAUSE 0x%08h, CAP_MISS expected %b", what, cause, cr_miss_owed));
  end
  if (!cr_lock_unknown && cause[CR_CAP_LOCK] !== (cr_exp_locks > cr_lock_mark)) begin
    tb_fail($sformatf("%s: INT_CAUSE 0x%08h, CAP_LOCK expected %b after %0d new locks", what, cause,
                      cr_exp_locks > cr_lock_mark, cr_exp_locks - cr_lock_mark));
  end
  cr_lock_unknown = 1'b0;
  cr_clear_causes();
endtask

// States seen while the end burst of an open trigger goes through: post,
// closing for at least the 64 cycles of its lines, then idle
task automatic cr_watch_end(int closing, int next_active, longint limit, string what);
  logic [31:0] status;
  int last_state;
  int reads;
  bit closing_seen;
  longint start;
  start = cycle;
  last_state = -1;
  reads = 0;
  closing_seen = 1'b0;
  forever begin
    cr_read(cr_cap(cr_ring, CR_STATUS), status);
    reads++;
    case (int'(status[29:28]))
      CR_POST_PHASE: begin
        if (closing_seen) tb_fail({what, ": post after closing"});
        if (status[19:16] != 4'(closing) || status[27:24] != 0 || status[23:20] != 4'(next_active))
          tb_fail($sformatf("%s: in post %s", what, cr_status_text(status)));
      end
      CR_CLOSING: begin
        closing_seen = 1'b1;
        if (status[19:16] != 4'(next_active) || status[27:24] != 4'(closing) || status[23:20] != 0)
          tb_fail($sformatf("%s: in closing %s", what, cr_status_text(status)));
        if (status[closing]) tb_fail($sformatf("%s: closing segment already locked", what));
      end
      CR_IDLE: begin
        if (!closing_seen) tb_fail($sformatf("%s: idle after post, closing never read", what));
        if (!status[closing]) tb_fail($sformatf("%s: idle with %s", what, cr_status_text(status)));
        $display("%s: closing read in the states of %0d reads, idle at cycle %0d", what, reads,
                 cycle);
        return;
      end
      default: tb_fail($sformatf("%s: %s while the end burst goes through", what,
                                 cr_status_text(status)));
    endcase
    if (int'(status[29:28]) != last_state) begin
      $display("%s: %s at cycle %0d", what, cr_status_text(status), cycle);
      last_state = int'(status[29:28]);
    end
    if (cycle - start > limit) begin
      tb_fail($sformatf("%s: end burst not through after %0d cycles", what, limit));
      return;
    end
  end
endtask

// ============================================================================
// Settings
// ============================================================================

task automatic test_cap_settings();
  int cases[6][3] = '{'{1, 1, 2}, '{2, 3, 3}, '{255, 1, 4}, '{37, 2, 6}, '{1, 4, 7}, '{255, 4, 0}};
  logic [15:0] unmapped[4] = '{16'h318, 16'h31C, 16'h3F8, 16'h3FC};
  logic [31:0] data;
  logic err;
  int size;
  int log2;
  int ring;
  int limit;
  int held;

  // Reset values of every ring
  for (int r = 0; r < RINGS; r++) begin
    string name;
    name = $sformatf("ring %0d at reset", r);
    cr_expect(cr_cap(r, CR_CTRL), 32'hFFFF_FFFF, 32'h1, {name, ", CAP_CTRL"});
    cr_expect(cr_cap(r, CR_POST), 32'hFFFF_FFFF, 32'h0, {name, ", CAP_POST"});
    cr_expect(cr_cap(r, CR_TRIGGER), 32'hFFFF_FFFF, 32'h0, {name, ", CAP_TRIGGER"});
    cr_expect(cr_cap(r, CR_FREE), 32'hFFFF_FFFF, 32'h0, {name, ", CAP_FREE"});
    cr_expect_status(r, 32'h0, name);
    cr_expect_missed(r, name);
  end
  foreach (unmapped[i]) begin
    u_apb.read(unmapped[i], data, err);
    if (err !== 1'b1) tb_fail($sformatf("read of unmapped 0x%04h answered OKAY", unmapped[i]));
    cr_write_expect(unmapped[i], 32'hFFFF_FFFF, 1'b1, $sformatf("unmapped 0x%04h", unmapped[i]));
  end

  // LOG2_SEGS from 1 to 4 only, on the merged word
  ring = 5;
  held = 1;
  for (int value = 0; value < 8; value++) begin
    bit good;
    good = value >= 1 && value <= 4;
    cr_write_expect(cr_cap(ring, CR_CTRL), 32'(value), !good, $sformatf("LOG2_SEGS %0d", value));
    if (good) held = value;
    cr_expect(cr_cap(ring, CR_CTRL), 32'hFFFF_FFFF, 32'(held), $sformatf(
              "CAP_CTRL after LOG2_SEGS %0d", value));
  end
  cr_write_expect(cr_cap(ring, CR_CTRL), 32'hFFFF_FFF9, 1'b0, "LOG2_SEGS 1 with upper bits set");
  cr_expect(cr_cap(ring, CR_CTRL), 32'hFFFF_FFFF, 32'h1, "CAP_CTRL reads its field only");
  cr_write_expect(cr_cap(ring, CR_CTRL), 32'h0000_0007, 1'b0, "LOG2_SEGS 7 under a low strobe",
                  4'b0010);
  cr_write_expect(cr_cap(ring, CR_CTRL), 32'h0000_0006, 1'b1, "LOG2_SEGS 6 under its strobe",
                  4'b0001);
  cr_write_expect(cr_cap(ring, CR_CTRL), 32'h0000_0003, 1'b0, "LOG2_SEGS 3 under its strobe",
                  4'b0001);
  cr_expect(cr_cap(ring, CR_CTRL), 32'hFFFF_FFFF, 32'h3, "CAP_CTRL after strobed writes");
  cr_write_expect(cr_cap(ring, CR_CTRL), 32'h1, 1'b0, "CAP_CTRL restore");

  // CAP_POST up to the segment lines minus 64, for the held size and count
  foreach (cases[c]) begin
    string name;
    size  = cases[c][0];
    log2  = cases[c][1];
    ring  = cases[c][2];
    limit = ((size * CR_LINES_PER_MB) >> log2) - 64;
    name  = $sformatf("ring %0d, %0d MiB in %0d segments", ring, size, 1 << log2);
    cr_write_expect(cr_ring_reg(ring, 16'h08), 32'(size), 1'b0, {name, ", RING_SIZE"});
    cr_write_expect(cr_cap(ring, CR_CTRL), 32'(log2), 1'b0, {name, ", CAP_CTRL"});
    cr_write_expect(cr_cap(ring, CR_POST), 32'(limit + 1), 1'b1, {name, ", CAP_POST over"});
    cr_expect(cr_cap(ring, CR_POST), 32'hFFFF_FFFF, 32'h0, {name, ", CAP_POST kept"});
    cr_write_expect(cr_cap(ring, CR_POST), 32'h00FF_FFFF, 1'b1, {name, ", CAP_POST all ones"});
    cr_write_expect(cr_cap(ring, CR_POST), 32'(limit), 1'b0, {name, ", CAP_POST at the limit"});
    cr_expect(cr_cap(ring, CR_POST), 32'hFFFF_FFFF, 32'(limit), {name, ", CAP_POST"});

    // A larger count or a smaller ring leaves CAP_POST over the limit
    if (log2 < 4) begin
      cr_write_expect(cr_cap(ring, CR_CTRL), 32'(log2 + 1), 1'b0, {name, ", more segments"});
    end else if (size > 1) begin
      cr_write_expect(cr_ring_reg(ring, 16'h08), 32'(size / 2), 1'b0, {name, ", smaller ring"});
    end
    if (log2 < 4 || size > 1) begin
      cr_write_expect(cr_ring_reg(ring, 16'h00), 32'h0000_0107, 1'b1, {
                      name, ", enable with CAP_POST over the limit"});
      cr_expect(cr_ring_reg(ring, 16'h00), 32'h0000_FF0F, 32'h0, {name, ", RING_CTRL kept"});
      cr_write_expect(cr_ring_reg(ring, 16'h00), 32'h0000_0105, 1'b0, {
                      name, ", drop-newest enable"});
      cr_write_expect(cr_ring_reg(ring, 16'h00), 32'h0000_0104, 1'b0, {
                      name, ", drop-newest disable"});
      cr_write_expect(cr_cap(ring, CR_CTRL), 32'(log2), 1'b0, {name, ", CAP_CTRL back"});
      cr_write_expect(cr_ring_reg(ring, 16'h08), 32'(size), 1'b0, {name, ", RING_SIZE back"});
    end

    // Enabled, the settings hold
    cr_write_expect(cr_ring_reg(ring, 16'h00), 32'h0000_0107, 1'b0, {name, ", capture enable"});
    cr_expect_status(ring, 32'h0, {name, ", enabled"});
    cr_write_expect(cr_cap(ring, CR_CTRL), 32'h2, 1'b1, {name, ", CAP_CTRL while enabled"});
    cr_write_expect(cr_cap(ring, CR_POST), 32'h0, 1'b1, {name, ", CAP_POST while enabled"});
    cr_expect(cr_cap(ring, CR_CTRL), 32'hFFFF_FFFF, 32'(log2), {name, ", CAP_CTRL kept"});
    cr_expect(cr_cap(ring, CR_POST), 32'hFFFF_FFFF, 32'(limit), {name, ", CAP_POST kept"});
    cr_write_expect(cr_ring_reg(ring, 16'h00), 32'h0000_0106, 1'b0, {name, ", clear EN only"});
    cr_write_expect(cr_cap(ring, CR_POST), 32'h0, 1'b0, {name, ", CAP_POST while disabled"});
    cr_write_expect(cr_cap(ring, CR_CTRL), 32'h1, 1'b0, {name, ", CAP_CTRL restore"});
    cr_write_expect(cr_ring_reg(ring, 16'h00), 32'h0, 1'b0, {name, ", RING_CTRL restore"});
    cr_write_expect(cr_ring_reg(ring, 16'h08), 32'h1, 1'b0, {name, ", RING_SIZE restore"});
  end

  // Upper bits of CAP_POST are ignored, and strobes merge with the held word
  ring = 2;
  cr_write_expect(cr_cap(ring, CR_POST), 32'hFF00_0040, 1'b0, "CAP_POST 64 with upper bits");
  cr_expect(cr_cap(ring, CR_POST), 32'hFFFF_FFFF, 32'h40, "CAP_POST reads its field only");
  cr_write_expect(cr_cap(ring, CR_POST), 32'h00FF_FFFF, 1'b0, "CAP_POST low byte", 4'b0001);
  cr_expect(cr_cap(ring, CR_POST), 32'hFFFF_FFFF, 32'hFF, "CAP_POST after its low byte");
  cr_write_expect(cr_cap(ring, CR_POST), 32'h00FF_FFFF, 1'b1, "CAP_POST high byte", 4'b0100);
  cr_expect(cr_cap(ring, CR_POST), 32'hFFFF_FFFF, 32'hFF, "CAP_POST kept after its high byte");
  cr_write_expect(cr_cap(ring, CR_POST), 32'h0, 1'b0, "CAP_POST restore");

  // A ring of size 0 has no CAP_POST in range. The size write itself is
  // outside this test, so its answer is only reported.
  ring = 1;
  cr_write(cr_ring_reg(ring, 16'h08), 32'h0, err);
  $display("RING_SIZE 0 answered PSLVERR %b", err);
  if (err === 1'b0) begin
    cr_write_expect(cr_cap(ring, CR_POST), 32'h0, 1'b1, "CAP_POST of a ring of size 0");
    cr_write_expect(cr_ring_reg(ring, 16'h00), 32'h0000_0107, 1'b1, "enable of a ring of size 0");
    cr_write_expect(cr_ring_reg(ring, 16'h08), 32'h1, 1'b0, "RING_SIZE restore");
  end

  // None of these refusals is a missed trigger
  for (int r = 0; r < RINGS; r++) cr_expect_missed(r, $sformatf("ring %0d after the settings", r));
  cr_expect_cause(CR_CAP_MISS, 1'b0, "after the settings");

  // A refused trigger counts, sets CAP_MISS and raises o_irq when enabled
  ring = 3;
  cr_write_expect(16'h024, 32'h0060_0000, 1'b0, "INT_ENABLE capture causes");
  cr_expect(16'h024, 32'hFFFF_FFFF, 32'h0060_0000, "INT_ENABLE capture causes");
  cr_write_expect(cr_cap(ring, CR_TRIGGER), 32'h1, 1'b1, "trigger of a disabled ring");
  cr_missed[ring]++;
  cr_expect_missed(ring, "after the trigger of a disabled ring");
  cr_expect_cause(CR_CAP_MISS, 1'b1, "after the trigger of a disabled ring");
  repeat (2) @(posedge clk);
  if (irq !== 1'b1) tb_fail("o_irq low with CAP_MISS set and enabled");
  for (int r = 0; r < RINGS; r++) cr_expect_missed(r, $sformatf("ring %0d beside ring 3", r));
  cr_write_expect(cr_cap(ring, CR_TRIGGER), 32'hFFFF_FFFE, 1'b0, "trigger write without bit 0");
  cr_write_expect(cr_cap(ring, CR_TRIGGER), 32'h1, 1'b0, "trigger with PSTRB[0] low", 4'b1110);
  cr_write_expect(cr_cap(ring, CR_FREE), 32'hFFFF, 1'b0, "CAP_FREE of an idle ring");
  cr_expect_missed(ring, "after writes that trigger nothing");
  cr_expect_status(ring, 32'h0, "after writes that trigger nothing");
  cr_write_expect(16'h020, 32'h1 << CR_CAP_MISS, 1'b0, "INT_CAUSE clear CAP_MISS");
  cr_expect_cause(CR_CAP_MISS, 1'b0, "after the clear");
  repeat (2) @(posedge clk);
  if (irq !== 1'b0) tb_fail("o_irq high after CAP_MISS was cleared");
  cr_write_expect(16'h024, 32'h0, 1'b0, "INT_ENABLE restore");
endtask

// ============================================================================
// Trigger acceptance, states, locks and records
// ============================================================================

task automatic test_cap_trigger(int port);
  logic [31:0] status;
  string what;
  what = $sformatf("trigger port %0d", port);
  cr_setup(port, 2, 200);

  // Refused while disabled and while enabled with another policy
  cr_trigger(1'b0, {what, ", ring disabled"});
  cr_write_expect(16'h020, 32'h1 << CR_CAP_MISS, 1'b0, "INT_CAUSE clear CAP_MISS");
  cr_miss_owed = 1'b0;
  cr_expect_cause(CR_CAP_MISS, 1'b0, {what, ", CAP_MISS cleared"});
  cr_write_expect(cr_ring_reg(cr_ring, 16'h00), cr_ctrl_word(1'b1, 2), 1'b0, "drop-newest enable");
  cr_trigger(1'b0, {what, ", drop-newest ring"});
  cr_write_expect(cr_ring_reg(cr_ring, 16'h00), cr_ctrl_word(1'b0, 2), 1'b0, "drop-newest disable");

  // Capture enabled, and writes that do not trigger
  cr_enable(what);
  cr_expect_missed(cr_ring, {what, ", kept by the enable"});
  cr_write_expect(cr_cap(cr_ring, CR_TRIGGER), 32'h2, 1'b0, {what, ", bit 0 clear"});
  cr_write_expect(cr_cap(cr_ring, CR_TRIGGER), 32'h1, 1'b0, {what, ", PSTRB[0] low"}, 4'b1110);
  cr_send(5);
  cr_checkpoint({what, ", pre-trigger"});

  // Armed, then post, with triggers refused while one is open
  cr_trigger(1'b1, {what, ", first"});
  cr_checkpoint({what, ", armed"});
  cr_expect_status(cr_ring, cr_status_word(CR_ARMED, 0, 1, 0, 0), {what, ", armed"});
  cr_trigger(1'b0, {what, ", while armed"});
  cr_send(2);
  cr_checkpoint({what, ", post"});
  cr_expect_status(cr_ring, cr_status_word(CR_POST_PHASE, 0, 1, 0, 0), {what, ", post"});
  cr_trigger(1'b0, {what, ", in post"});
  cr_send(1);
  cr_checkpoint({what, ", 192 lines after the trigger"});

  // The fourth burst after the trigger ends it, and the next goes to segment 1
  cr_send(3);
  cr_watch_end(0, 1, 20_000, {what, ", first end burst"});
  cr_checkpoint({what, ", first lock"});
  cr_expect_status(cr_ring, cr_status_word(CR_IDLE, 1, 0, 0, 16'h0001), {what, ", first lock"});

  // Frees of segments that are not locked, and of bits above the count
  cr_free(16'hFFFE, {what, ", unlocked segments"});
  cr_checkpoint({what, ", after freeing unlocked segments"});

  // Two more captures leave the active segment alone unlocked
  for (int capture = 0; capture < 2; capture++) begin
    cr_trigger(1'b1, $sformatf("%s, capture %0d", what, capture + 2));
    cr_send(5);
    cr_checkpoint($sformatf("%s, capture %0d", what, capture + 2));
  end
  cr_expect_status(cr_ring, cr_status_word(CR_IDLE, 3, 0, 0, 16'h0007), {what, ", three locked"});
  cr_trigger(1'b0, {what, ", every other segment locked"});
  cr_send(2);
  cr_checkpoint({what, ", capturing with every other segment locked"});

  // A freed segment is reserved by the next trigger
  cr_free(16'h0002, {what, ", segment 1"});
  cr_checkpoint({what, ", segment 1 freed"});
  cr_trigger(1'b1, {what, ", after the free"});
  reg_read(cr_cap(cr_ring, CR_STATUS), status);
  if (status[23:20] != 4'd1) begin
    tb_fail($sformatf("%s: trigger after the free reserved %s", what, cr_status_text(status)));
  end
  cr_send(4);
  cr_checkpoint({what, ", capture into segment 1"});
  cr_expect_status(cr_ring, cr_status_word(CR_IDLE, 1, 0, 0, 16'h000D), {what, ", segment 3 locked"});

  // CAP_POST 0: the trigger burst is also the end burst, here of one line
  cr_disable(what);
  cr_post = 0;
  cr_write_expect(cr_cap(cr_ring, CR_POST), 32'h0, 1'b0, {what, ", CAP_POST 0"});
  cr_enable({what, ", CAP_POST 0"});
  cr_send(1, 64);
  cr_checkpoint({what, ", before the CAP_POST 0 trigger"});
  cr_trigger(1'b1, {what, ", CAP_POST 0"});
  cr_send(1, 64);
  cr_send(1, 128);
  cr_checkpoint({what, ", CAP_POST 0"});
  cr_expect_status(cr_ring, cr_status_word(CR_IDLE, 1, 0, 0, 16'h0001), {what, ", CAP_POST 0"});
  if (cr_flags_seen != cr_exp_triggers) begin
    tb_fail($sformatf("%s: %0d trigger flags for %0d accepted triggers", what, cr_flags_seen,
                      cr_exp_triggers));
  end
  st_port_check_records(port, cr_first, hly_model_stash_port_count(port) - 1, what);
endtask

// ============================================================================
// TC-1: a trigger while the previous segment is closing
// ============================================================================

task automatic test_cap_closing(int port);
  logic [31:0] status;
  logic err;
  int hits;
  int end_index;
  int retired;
  longint written;
  string what;
  cr_setup(port, 2, 128);
  cr_enable("closing");
  cr_send(3);
  cr_checkpoint("closing, pre-trigger");
  hits = 0;
  for (int attempt = 0; attempt < 6 && hits < 3; attempt++) begin
    what = $sformatf("closing port %0d attempt %0d", port, attempt);
    cr_trigger(1'b1, what);
    end_index = cr_next_index() + 1;
    cr_send(2);

    // STATE 3 shows the end burst granted. REC_PROD read after the write
    // shows it not yet retired when the write was checked.
    cr_wait_state(CR_CLOSING, 20_000, what, status);
    cr_write(cr_cap(cr_ring, CR_TRIGGER), 32'h1, err);
    written = apb_access_cycle();
    cr_retired(retired);
    if (retired <= end_index) begin
      hits++;
      if (err !== 1'b1) tb_fail($sformatf("%s: trigger accepted while closing", what));
      else cr_refused(what);
      $display("%s: trigger refused while segment %0d was closing", what, status[27:24]);
    end else if (err === 1'b1) begin
      $display("%s: end burst retired before the trigger was read back, refused", what);
      cr_refused(what);
    end else begin
      $display("%s: end burst retired before the trigger, which was accepted", what);
      cr_events.push_back('{CR_EV_TRIGGER, cr_next_index(), written, cr_post});
      cr_send(2);
    end
    cr_checkpoint(what);
    cr_free(cr_exp_locked, what);
    cr_checkpoint({what, ", freed"});
  end
  if (hits == 0) tb_fail("closing: no trigger write fell between an end burst's grant and retirement");
  $display("closing: %0d triggers written while a segment was closing", hits);
  st_port_check_records(port, cr_first, hly_model_stash_port_count(port) - 1, "closing");
endtask

// ============================================================================
// TC-2: disable and enable with an end burst in flight
// ============================================================================

task automatic test_cap_reenable(int port);
  logic [31:0] status;
  int end_index;
  int retired;
  int hits;
  string what;
  cr_setup(port, 2, 128);
  cr_enable("re-enable");
  cr_send(2);
  cr_checkpoint("re-enable, pre-trigger");
  hits = 0;
  for (int attempt = 0; attempt < 4 && hits < 2; attempt++) begin
    what = $sformatf("re-enable port %0d attempt %0d", port, attempt);
    cr_trigger(1'b1, what);
    end_index = cr_next_index() + 1;
    cr_send(2);
    cr_wait_state(CR_CLOSING, 20_000, what, status);
    cr_disable(what);
    cr_enable(what);
    cr_retired(retired);
    cr_events[cr_events.size()-1].value = retired;
    if (retired <= end_index) begin
      hits++;
      $display("%s: disabled and enabled while segment %0d was closing", what, status[27:24]);
      cr_checkpoint(what);
      cr_expect_status(cr_ring, 32'h0, {what, ", after the enable"});
    end else begin
      $display("%s: end burst retired before the enable", what);
      cr_lock_unknown = 1'b1;
      cr_checkpoint(what);
    end

    // The enable closed the trigger, and a new capture locks segment 0
    cr_trigger(1'b1, {what, ", next capture"});
    cr_send(3);
    cr_checkpoint({what, ", next capture"});
    cr_expect_status(cr_ring, cr_status_word(CR_IDLE, 1, 0, 0, 16'h0001), {what, ", next capture"});
    cr_disable(what);
    cr_enable(what);
    cr_checkpoint({what, ", enabled again"});
  end
  if (hits == 0) tb_fail("re-enable: no enable fell between an end burst's grant and retirement");
  st_port_check_records(port, cr_first, hly_model_stash_port_count(port) - 1, "re-enable");
endtask

// ============================================================================
// Races of the trigger write
// ============================================================================

// A free of the last locked segment and a trigger, in either order, with
// bursts flowing
task automatic test_cap_race_free(int port);
  logic [31:0] status;
  logic err;
  int lo;
  string what;
  what = $sformatf("race free port %0d", port);
  cr_setup(port, 1, 100);
  cr_enable(what);
  cr_send(2);
  cr_checkpoint({what, ", pre-trigger"});
  cr_trigger(1'b1, {what, ", first capture"});
  cr_send(2);
  cr_checkpoint({what, ", first capture"});
  cr_expect_status(cr_ring, cr_status_word(CR_IDLE, 1, 0, 0, 16'h0001), {what, ", segment 0 locked"});
  cr_trigger(1'b0, {what, ", segment 0 locked"});
  cr_checkpoint({what, ", refused"});

  // Free, then trigger in the next transfer
  cr_send(12);
  wait_cycles(100);
  cr_retired(lo);
  cr_write_expect(cr_cap(cr_ring, CR_FREE), 32'h1, 1'b0, {what, ", free"});
  cr_events.push_back('{CR_EV_FREE, lo, apb_access_cycle(), 1});
  cr_write(cr_cap(cr_ring, CR_TRIGGER), 32'h1, err);
  if (err !== 1'b0) tb_fail($sformatf("%s: trigger after the free refused", what));
  cr_events.push_back('{CR_EV_TRIGGER, lo, apb_access_cycle(), cr_post});
  cr_read(cr_cap(cr_ring, CR_STATUS), status);
  if (status[15:0] != 16'h0) tb_fail($sformatf("%s: after the free %s", what, cr_status_text(status)));
  cr_checkpoint({what, ", free then trigger"});
  cr_expect_status(cr_ring, cr_status_word(CR_IDLE, 0, 0, 0, 16'h0002), {what, ", segment 1 locked"});

  // Trigger, then free in the next transfer
  cr_send(12);
  wait_cycles(100);
  cr_retired(lo);
  cr_write(cr_cap(cr_ring, CR_TRIGGER), 32'h1, err);
  cr_write_expect(cr_cap(cr_ring, CR_FREE), 32'h2, 1'b0, {what, ", free after the trigger"});
  cr_events.push_back('{CR_EV_FREE, lo, apb_access_cycle(), 2});
  if (err !== 1'b1) tb_fail($sformatf("%s: trigger before the free accepted", what));
  cr_refused({what, ", trigger then free"});
  cr_read(cr_cap(cr_ring, CR_STATUS), status);
  if (status[15:0] != 16'h0 || status[29:28] != 2'd0) begin
    tb_fail($sformatf("%s: after the trigger and the free %s", what, cr_status_text(status)));
  end
  cr_checkpoint({what, ", trigger then free"});
  cr_trigger(1'b1, {what, ", after both"});
  cr_send(3);
  cr_checkpoint({what, ", after both"});
  cr_expect_status(cr_ring, cr_status_word(CR_IDLE, 1, 0, 0, 16'h0001), {what, ", end"});
endtask

// Triggers and disables in both orders, with and without bursts in flight
task automatic test_cap_race_disable(int port);
  string what;
  what = $sformatf("race disable port %0d", port);
  cr_setup(port, 2, 200);
  cr_enable(what);
  cr_send(2);
  cr_checkpoint({what, ", pre-trigger"});

  // Disable, then trigger
  cr_send(10);
  wait_cycles(150);
  cr_disable({what, ", disable then trigger"});
  cr_trigger(1'b0, {what, ", disable then trigger"});
  cr_checkpoint({what, ", disable then trigger"});
  cr_enable({what, ", disable then trigger"});

  // Trigger on the quiet ring, then disable: armed until the next enable
  cr_trigger(1'b1, {what, ", quiet trigger then disable"});
  cr_disable({what, ", quiet trigger then disable"});
  cr_checkpoint({what, ", quiet trigger then disable"});
  cr_expect_status(cr_ring, cr_status_word(CR_ARMED, 0, 1, 0, 0), {what, ", armed while disabled"});
  cr_send(3);
  cr_checkpoint({what, ", bursts while disabled"});
  cr_expect_status(cr_ring, cr_status_word(CR_ARMED, 0, 1, 0, 0), {what, ", still armed"});
  cr_trigger(1'b0, {what, ", while disabled and armed"});
  cr_enable({what, ", closing the armed trigger"});
  cr_checkpoint({what, ", enabled"});
  cr_expect_status(cr_ring, 32'h0, {what, ", enabled"});

  // Trigger burst granted, then disable: post until the next enable, and
  // bursts dropped while disabled count no post-trigger lines
  cr_trigger(1'b1, {what, ", trigger burst then disable"});
  cr_send(1);
  cr_checkpoint({what, ", trigger burst then disable"});
  cr_expect_status(cr_ring, cr_status_word(CR_POST_PHASE, 0, 1, 0, 0), {what, ", post"});
  cr_disable({what, ", trigger burst then disable"});
  cr_send(4);
  cr_checkpoint({what, ", post while disabled"});
  cr_expect_status(cr_ring, cr_status_word(CR_POST_PHASE, 0, 1, 0, 0), {what, ", still post"});
  cr_trigger(1'b0, {what, ", while disabled in post"});
  cr_enable({what, ", closing the trigger in post"});
  cr_checkpoint({what, ", enabled after post"});
  cr_expect_status(cr_ring, 32'h0, {what, ", enabled after post"});

  // Trigger, then disable, with bursts flowing. Either outcome of the race
  // is allowed, and the replay checks the records against it.
  cr_send(10);
  wait_cycles(150);
  cr_trigger(1'b1, {what, ", trigger then disable"});
  cr_disable({what, ", trigger then disable"});
  cr_checkpoint({what, ", trigger then disable"});
  $display("%s: trigger then disable left STATE %0d", what, cr_exp_state);
  cr_enable({what, ", after the race"});
  cr_checkpoint({what, ", after the race"});
  cr_expect_status(cr_ring, 32'h0, {what, ", after the race"});

  // A whole capture after the races
  cr_trigger(1'b1, {what, ", last capture"});
  cr_send(5);
  cr_checkpoint({what, ", last capture"});
  cr_expect_status(cr_ring, cr_status_word(CR_IDLE, 1, 0, 0, 16'h0001), {what, ", last capture"});
endtask

// Triggers around a commit that changes the ring's window, and an end burst
// granted into the changed window
task automatic test_cap_race_commit(int port);
  logic [31:0] plain;
  logic [31:0] marked;
  logic [31:0] status;
  logic [15:0] shadow;
  int lo;
  int end_index;
  int retired;
  int closing;
  int hits;
  logic err;
  string what;
  what = $sformatf("race commit port %0d", port);
  cr_setup(port, 2, 200);
  cr_enable(what);
  cr_send(2);
  cr_checkpoint({what, ", pre-trigger"});

  // The NT bit changes the window without moving a line
  plain  = st_ring_win_ctrl(cr_ring, 1'b0, ST_RING_PART);
  marked = plain | (32'h1 << 11);
  shadow = 16'h100 + 16'(16 * (port == 0 ? ST_WIN_RING0 : ST_WIN_RING1));

  // Commit, then trigger in the next transfer
  reg_write(shadow, marked);
  cr_send(12);
  wait_cycles(150);
  cr_retired(lo);
  cr_write_expect(16'h00C, 32'h1, 1'b0, {what, ", commit"});
  cr_write(cr_cap(cr_ring, CR_TRIGGER), 32'h1, err);
  if (err !== 1'b0) tb_fail($sformatf("%s: trigger after the commit refused", what));
  cr_events.push_back('{CR_EV_TRIGGER, lo, apb_access_cycle(), cr_post});
  cr_wait_commit(50_000, what);
  cr_checkpoint({what, ", commit then trigger"});

  // Trigger, then commit in the next transfer
  reg_write(shadow, plain);
  cr_send(12);
  wait_cycles(150);
  cr_trigger(1'b1, {what, ", trigger then commit"});
  cr_write_expect(16'h00C, 32'h1, 1'b0, {what, ", commit after the trigger"});
  cr_wait_commit(50_000, what);
  cr_checkpoint({what, ", trigger then commit"});

  // Commit with the end burst granted and not retired. The swap waits for
  // its record, so the segment is locked once COMMIT_PENDING reads 0.
  hits = 0;
  for (int attempt = 0; attempt < 4 && hits < 2; attempt++) begin
    string name;
    name = $sformatf("%s attempt %0d", what, attempt);
    reg_write(shadow, (attempt % 2 == 0) ? marked : plain);
    cr_trigger(1'b1, name);
    end_index = cr_next_index() + 3;
    cr_send(4);
    cr_wait_state(CR_CLOSING, 20_000, name, status);
    closing = int'(status[27:24]);
    cr_write_expect(16'h00C, 32'h1, 1'b0, {name, ", commit"});
    cr_retired(retired);
    cr_wait_commit(50_000, name);
    cr_read(cr_cap(cr_ring, CR_STATUS), status);
    if (retired <= end_index) hits++;
    $display("%s: commit written with the end burst %s", name,
             retired <= end_index ? "in flight" : "already retired");
    if (status[29:28] != 2'd0 || !status[closing]) begin
      tb_fail($sformatf("%s: segment %0d not locked when the commit completed, %s", name, closing,
                        cr_status_text(status)));
    end
    cr_checkpoint(name);
    cr_free(cr_exp_locked, name);
    cr_checkpoint({name, ", freed"});
  end
  if (hits == 0) tb_fail({what, ": no commit was written while an end burst was in flight"});
endtask

// ============================================================================
// Reset
// ============================================================================

// Every ring's capture registers and RING_CTRL at their reset values, and
// neither capture cause
task automatic cr_expect_reset_values(string what);
  for (int r = 0; r < RINGS; r++) begin
    string name;
    name = $sformatf("%s, ring %0d", what, r);
    cr_expect(cr_cap(r, CR_CTRL), 32'hFFFF_FFFF, 32'h1, {name, ", CAP_CTRL"});
    cr_expect(cr_cap(r, CR_POST), 32'hFFFF_FFFF, 32'h0, {name, ", CAP_POST"});
    cr_expect_status(r, 32'h0, name);
    cr_expect_missed(r, name);
    cr_expect(cr_ring_reg(r, 16'h00), 32'h0001_FF0F, 32'h0, {name, ", RING_CTRL"});
    cr_expect(cr_ring_reg(r, 16'h0C), 32'hFFFF_FFFF, 32'h0, {name, ", RING_PROD"});
  end
  cr_expect_cause(CR_CAP_MISS, 1'b0, what);
  cr_expect_cause(CR_CAP_LOCK, 1'b0, what);
endtask

// Reset with a CAP_TRIGGER write presented in the first cycle after it
task automatic cr_reset_with_trigger(int ring, output logic err);
  bit done;
  logic answer;
  longint access;
  int predicted;
  logic [31:0] status;
  done = 1'b0;
  rst_n <= 1'b0;
  @(posedge clk);
  g_host[0].u_host.flush();
  g_host[1].u_host.flush();
  g_host[2].u_host.flush();
  g_host[3].u_host.flush();
  u_stash.flush();
  u_stash1.flush();
  hly_model_forget();
  dt_forget_windows();
  repeat (4) @(posedge clk);

  // The APB BFM leaves reset one edge ahead of the block
  @(negedge clk);
  force u_apb.i_rst_n = 1'b1;
  cr_psel_first = -1;
  cr_psel_watch = 1'b1;
  fork
    begin
      u_apb.write(cr_cap(ring, CR_TRIGGER), 32'h1, answer);
      access = apb_access_cycle();
      done   = 1'b1;
    end
    begin
      @(posedge clk);
      @(posedge clk);
      release u_apb.i_rst_n;
    end
  join_none
  @(posedge clk);
  rst_n <= 1'b1;
  wait (done);
  err = answer;
  cr_psel_watch = 1'b0;
  if (cr_psel_first != dt_rst_rise) begin
    tb_fail($sformatf("first-cycle trigger: APB setup at %0d, reset ended at %0d", cr_psel_first,
                      dt_rst_rise));
  end
  predicted = hly_model_apb_write(int'(cr_cap(ring, CR_TRIGGER)), 1, 'hF, access);
  if (predicted >= 0 && err !== 1'(predicted)) begin
    tb_fail($sformatf("first-cycle trigger: PSLVERR %b, model expects %0d", err, predicted));
  end
  do reg_read(16'h008, status); while (!status[0]);
endtask

task automatic test_cap_reset(int port);
  logic [31:0] status;
  logic err;
  string what;
  what = $sformatf("reset port %0d", port);
  cr_setup(port, 2, 2000);
  cr_enable(what);
  cr_send(2);
  cr_checkpoint({what, ", pre-trigger"});
  cr_trigger(1'b1, {what, ", capture"});
  cr_trigger(1'b0, {what, ", while open"});

  // Reset in the post-trigger phase with bursts in flight
  cr_send(20);
  cr_wait_state(CR_POST_PHASE, 20_000, what, status);
  wait_cycles(300);
  cr_read(cr_cap(cr_ring, CR_STATUS), status);
  $display("%s: reset at cycle %0d with %s, %0d bursts waiting", what, cycle,
           cr_status_text(status), st_port_pending(port));
  if (status[29:28] != 2'd2) tb_fail($sformatf("%s: not in post at the reset, %s", what,
                                               cr_status_text(status)));
  if (st_port_pending(port) == 0) tb_fail($sformatf("%s: no burst left at the reset", what));
  reset_block(dt_reset_cycles(6));
  st_rec_on = 1'b0;
  dt_forget_windows();
  foreach (cr_missed[r]) cr_missed[r] = 0;
  cr_expect_reset_values({what, ", after reset"});
  wait_cycles(2000);
  cr_expect_reset_values({what, ", 2000 cycles after reset"});

  // A trigger in the first cycle after reset finds its ring disabled
  cr_reset_with_trigger(cr_ring, err);
  if (err !== 1'b1) tb_fail($sformatf("%s: trigger in the first cycle after reset accepted", what));
  cr_missed[cr_ring] = 1;
  for (int r = 0; r < RINGS; r++) cr_expect_missed(r, $sformatf("%s, first-cycle trigger", what));
  cr_expect_cause(CR_CAP_MISS, 1'b1, {what, ", first-cycle trigger"});
  cr_expect_cause(CR_CAP_LOCK, 1'b0, {what, ", first-cycle trigger"});
  cr_expect_status(cr_ring, 32'h0, {what, ", first-cycle trigger"});
endtask

// ============================================================================
// Dispatch
// ============================================================================

function automatic int cr_port_arg();
  int port;
  if (!$value$plusargs("CAP_PORT=%d", port)) port = 0;
  return port;
endfunction

initial begin
  if (test_selected("cap_settings")) begin
    wait_ready();
    test_cap_settings();
    finish_test();
  end
end

initial begin
  if (test_selected("cap_trigger")) begin
    wait_ready();
    test_cap_trigger(cr_port_arg());
    st_finish_report();
    finish_test();
  end
end

initial begin
  if (test_selected("cap_closing")) begin
    wait_ready();
    test_cap_closing(cr_port_arg());
    st_finish_report();
    finish_test();
  end
end

initial begin
  if (test_selected("cap_reenable")) begin
    wait_ready();
    test_cap_reenable(cr_port_arg());
    st_finish_report();
    finish_test();
  end
end

initial begin
  if (test_selected("cap_race_free")) begin
    wait_ready();
    test_cap_race_free(cr_port_arg());
    st_finish_report();
    finish_test();
  end
end

initial begin
  if (test_selected("cap_race_disable")) begin
    wait_ready();
    test_cap_race_disable(cr_port_arg());
    st_finish_report();
    finish_test();
  end
end

initial begin
  if (test_selected("cap_race_commit")) begin
    wait_ready();
    test_cap_race_commit(cr_port_arg());
    st_finish_report();
    finish_test();
  end
end

initial begin
  if (test_selected("cap_reset")) begin
    wait_ready();
    test_cap_reset(cr_port_arg());
    st_finish_report();
    finish_test();
  end
end
