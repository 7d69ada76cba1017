// ============================================================================
// stash_policy.svh : ring policies with fast and slow consumers
// ============================================================================

logic [31:0] sp_seq = 32'h0;

// Bursts of the port's channel 0 summing to about `lines` ring lines
task automatic sp_send_lines(int lines, bit sizes_random, int port = 0);
  hly_stash_burst burst;
  int bytes;
  while (lines > 0) begin
    bytes = sizes_random ? st_random_length() : 4096;
    burst = st_burst(0, sp_seq, bytes);
    sp_seq++;
    st_port_send(port, burst);
    lines -= bytes / 64;
  end
endtask

// Ring 0, whose bursts come from the given port
task automatic sp_consume(int limit_lines, string what, int port = 0);
  st_port_consume(port, 0, limit_lines, what);
endtask

// Refused and accepted consumer pointer writes on a quiet ring
task automatic sp_cons_writes(string what);
  longint cons;
  longint vis;
  longint entries;
  logic [31:0] value;
  entries = hly_model_stash_ring(0, RING_ENTRIES);
  cons = hly_model_stash_ring(0, RING_CONSUMER);
  vis = hly_model_stash_ring(0, RING_VISIBLE);
  $display("%s: consumer 0x%08h, producer 0x%08h", what, cons, vis);
  st_errlog_clear();
  reg_write(16'h410, 32'(vis) + 32'h1);
  st_check_errlog({what, ", consumer past the producer"});
  dt_errlog_expect(ERR_CONS_REFUSED, ERR_SRC_REGS, {what, ", consumer past the producer"});
  reg_write(16'h410, 32'(entries));
  reg_write(16'h410, 32'(cons) ^ 32'h8000_0000);
  if (cons != vis) begin
    reg_write(16'h410, 32'(cons) + 32'h1);
    reg_read(16'h410, value);
  end
  reg_write(16'h510, 32'h0000_0000);
  reg_write(16'h510, 32'h00FF_0000);
  st_check_errlog({what, ", refused writes"});
endtask

task automatic sp_loss_report(string what);
  $display("%s: ring 0 lost %0d lines, fill %0d of %0d", what, hly_model_stash_ring(0, RING_LOST),
           hly_model_stash_ring(0, RING_FILL), hly_model_stash_ring(0, RING_ENTRIES));
endtask

task automatic test_stash_policy(int policy);
  string name;
  longint entries;
  longint held;
  int first;
  int fast_rounds = 6;
  int slow_rounds = 3;
  int slow_lines = 0;
  int consumer_wait = 5000;
  name = (policy == 0) ? "backpressure" : (policy == 1) ? "overwrite" : "drop-newest";

  // Shorter runs: fewer rounds, fewer lines per slow round, a later consumer
  void'($value$plusargs("FAST_ROUNDS=%d", fast_rounds));
  void'($value$plusargs("SLOW_ROUNDS=%d", slow_rounds));
  void'($value$plusargs("SLOW_LINES=%d", slow_lines));
  void'($value$plusargs("CONSUMER_WAIT=%d", consumer_wait));

  st_setup(1'b1);
  st_ring(0, ST_RING0_MB, 1, policy, 8'b0000_0001);
  st_channel(0, sp_seq, 1'b1);
  entries = hly_model_stash_ring(0, RING_ENTRIES);
  reg_write(16'h414, 32'(entries / 2));
  reg_write(16'h514, 32'd300);
  if (slow_lines == 0) slow_lines = int'(policy == 0 ? entries * 3 : entries + entries / 3);

  // Consumer faster than the producer: the ring never fills and wraps
  for (int round = 0; round < fast_rounds; round++) begin
    sp_send_lines(int'(entries) / 4, 1'b1);
    st_wait_quiet(200_000, $sformatf("%s fast consumer round %0d", name, round));
    sp_consume(512, $sformatf("%s fast consumer round %0d", name, round));
  end
  sp_loss_report({name, " fast consumer"});
  if (hly_model_stash_ring(0, RING_LOST) != 0) tb_fail({name, ": loss with a fast consumer"});
  st_check_regs({name, " fast consumer"});
  sp_cons_writes({name, " fast consumer"});

  // Producer faster than the consumer
  first = hly_model_stash_count();
  held  = u_stash.held_cycles;
  if (policy == 0) begin
    // The consumer runs beside the producer, which waits for space
    fork
      sp_send_lines(slow_lines, 1'b0);
      begin
        wait_cycles(consumer_wait);
        while (u_stash.pending() != 0 ||
               hly_model_stash_retired_count() != hly_model_stash_count()) begin
          sp_consume(256, {name, " slow consumer"});
          wait_cycles(3000);
        end
      end
    join
  end else begin
    // Ring overrun between the consumer's visits
    for (int round = 0; round < slow_rounds; round++) begin
      sp_send_lines(slow_lines, 1'b1);
      st_wait_quiet(300_000, $sformatf("%s slow consumer round %0d", name, round));
      st_check_regs($sformatf("%s slow consumer round %0d", name, round));
      sp_consume(1024, $sformatf("%s slow consumer round %0d", name, round));
    end
  end
  st_wait_quiet(300_000, {name, " slow consumer"});
  sp_loss_report({name, " slow consumer"});
  if (policy != 0 && hly_model_stash_ring(0, RING_LOST) == 0)
    tb_fail({name, ": no loss with a slow consumer"});
  if (policy == 0 && hly_model_stash_ring(0, RING_LOST) != 0)
    tb_fail({name, ": loss under backpressure"});
  $display("%s slow consumer: TREADY low for %0d cycles with a beat waiting", name,
           u_stash.held_cycles - held);
  if (policy == 0 && u_stash.held_cycles == held) tb_fail({name, ": the producer never waited"});
  st_check_regs({name, " slow consumer"});
  st_check_records(first, hly_model_stash_count() - 1, {name, " slow consumer"});
  sp_cons_writes({name, " slow consumer"});
  $display("%s: %s", name, st_summary(0, hly_model_stash_count() - 1));
endtask

initial begin
  if (test_selected("stash_policy_backpressure")) begin
    wait_ready();
    test_stash_policy(0);
    st_finish_report();
    finish_test();
  end
end

initial begin
  if (test_selected("stash_policy_overwrite")) begin
    wait_ready();
    test_stash_policy(1);
    st_finish_report();
    finish_test();
  end
end

initial begin
  if (test_selected("stash_policy_drop")) begin
    wait_ready();
    test_stash_policy(2);
    st_finish_report();
    finish_test();
  end
end
