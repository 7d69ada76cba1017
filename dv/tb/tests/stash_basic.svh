// ============================================================================
// stash_basic.svh : good bursts on several channels into two rings
// ============================================================================

task automatic test_stash_basic();
  hly_stash_burst burst;
  logic [31:0] next_seq[PORT_CHANNELS];
  int bursts = 60;
  int channel;
  int last;
  void'($value$plusargs("BURSTS=%d", bursts));

  st_setup(1'b0);
  st_ring(0, ST_RING0_MB, 1, 0, 8'b0000_0011);
  st_ring(1, ST_RING1_MB, 2, 0, 8'b0000_1100);
  for (int c = 0; c < 4; c++) begin
    next_seq[c] = 32'h1000 * c + 32'hFFFF_FFF0 * (c == 3);
    st_channel(c, next_seq[c], 1'b1);
  end
  st_check_regs("after enable");

  // Good bursts in order on channels 0 to 3, with bubbles half the time
  for (int i = 0; i < bursts; i++) begin
    channel = pick(0, 3);
    burst = st_burst(channel, next_seq[channel], st_random_length());
    burst.idle_before = pick(0, 99) < 20 ? pick(1, 20) : 0;
    next_seq[channel]++;
    st_send(burst);
    if (i == bursts / 2) u_stash.set_bubbles(30);
  end
  st_wait_quiet(200_000, "basic");
  u_stash.set_bubbles(0);
  last = hly_model_stash_count() - 1;
  $display("basic: %s", st_summary(0, last));
  for (int index = 0; index <= last; index++) begin
    if (hly_model_stash_field(index, FIELD_CLASS) != CLS_GOOD) begin
      tb_fail($sformatf("basic: burst %0d of the test is not good in the model", index));
    end
  end

  st_check_records(0, last, "basic");
  st_check_ring(0, 0, int'(hly_model_stash_ring(0, RING_FILL)), "basic");
  st_check_ring(1, 0, int'(hly_model_stash_ring(1, RING_FILL)), "basic");
  st_check_regs("basic");
  st_check_errlog("basic");
endtask

initial begin
  if (test_selected("stash_basic")) begin
    wait_ready();
    test_stash_basic();
    st_finish_report();
    finish_test();
  end
end
