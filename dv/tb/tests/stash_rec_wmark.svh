// ============================================================================
// stash_rec_wmark.svh : record-ring watermark cause and interrupt
// ============================================================================

localparam int RW_CAUSE_BIT = 19;
localparam logic [31:0] RW_CAUSE = 32'(1) << RW_CAUSE_BIT;

// Cause as the test expects it: sticky from the first cycle in which the
// enabled ring's fill level is at or above the watermark until a W1C write
bit rw_cause = 1'b0;
bit rw_enabled = 1'b0;
logic [31:0] rw_wmark = 32'h0;
logic [31:0] rw_next_seq = 32'h0;

function automatic bit rw_level_reached();
  return hly_model_stash_rec(2) != 0 && hly_model_stash_rec(0) >= longint'(rw_wmark);
endfunction

// Quiet fill level, REC_PROD and REC_CONS against the model, then the cause
// and o_irq
task automatic rw_check(string what);
  logic [31:0] value;
  st_poll_retired(what);
  reg_read(16'h50C, value);
  reg_read(16'h510, value);
  rw_cause |= rw_level_reached();
  wait_cycles(3);
  reg_read(16'h020, value);
  if (value[RW_CAUSE_BIT] !== rw_cause) begin
    tb_fail($sformatf("%s: INT_CAUSE.REC_WMARK %b, expected %b with %0d records at watermark %0d",
                      what, value[RW_CAUSE_BIT], rw_cause, hly_model_stash_rec(0), rw_wmark));
  end
  if (irq !== (rw_cause && rw_enabled)) begin
    tb_fail($sformatf("%s: o_irq %b, expected %b (cause %b, enable %b)", what, irq,
                      rw_cause && rw_enabled, value[RW_CAUSE_BIT], rw_enabled));
  end
  $display("%s: %0d records, watermark %0d, cause %b, o_irq %b at cycle %0d", what,
           hly_model_stash_rec(0), rw_wmark, value[RW_CAUSE_BIT], irq, cycle);
endtask

task automatic rw_clear_cause(string what);
  reg_write(16'h020, RW_CAUSE);
  rw_cause = 1'b0;
  wait_cycles(2);
  rw_check(what);
endtask

task automatic rw_set_wmark(logic [31:0] records, string what);
  reg_write(16'h514, records);
  rw_wmark = records;
  rw_check(what);
endtask

task automatic rw_set_enable(bit enable, string what);
  reg_write(16'h024, enable ? RW_CAUSE : 32'h0);
  rw_enabled = enable;
  rw_check(what);
endtask

// Bursts of one line on channel 0, each followed by its record
task automatic rw_send(int bursts, string what);
  for (int i = 0; i < bursts; i++) begin
    st_send(st_burst(0, rw_next_seq, 64));
    rw_next_seq++;
  end
  st_wait_quiet(50_000, what);
  rw_check(what);
endtask

// Consumer moves REC_CONS forward by a number of records
task automatic rw_consume(int records, string what);
  logic [31:0] cons;
  reg_read(16'h510, cons);
  reg_write(16'h510, cons + 32'(records));
  rw_check(what);
endtask

task automatic test_stash_rec_wmark();
  int last;

  st_setup(1'b0);
  st_ring(0, ST_RING0_MB, 1, 0, 8'b0000_0001);
  st_channel(0, rw_next_seq, 1'b1);

  // Reset watermark of 0 is reached by an empty ring
  rw_check("empty ring at watermark 0");
  rw_set_wmark(4, "watermark 4");
  rw_clear_cause("cleared below the watermark");
  rw_set_enable(1'b1, "interrupt enabled");

  // Fill level climbs to the watermark one record at a time
  for (int records = 1; records <= 6; records++) begin
    rw_send(1, $sformatf("%0d records sent", records));
  end

  // W1C while the level still holds, and a write of 0
  rw_clear_cause("W1C at 6 records, set again");
  reg_write(16'h020, ~RW_CAUSE);
  rw_check("write of 0 to the cause bit");

  // Consumer takes the level below the watermark
  rw_consume(2, "consumed to 4 records");
  rw_clear_cause("W1C at 4 records, set again");
  rw_consume(1, "consumed to 3 records, cause held");
  rw_clear_cause("W1C at 3 records");

  // Watermark written down to the level, then the enable cleared
  rw_set_wmark(3, "watermark lowered to 3");
  rw_set_enable(1'b0, "interrupt disabled with the cause set");
  rw_set_enable(1'b1, "interrupt enabled again");
  rw_set_wmark(10, "watermark raised to 10");
  rw_clear_cause("W1C under watermark 10");

  // Several records at once
  rw_send(6, "9 records");
  rw_send(3, "12 records");
  rw_set_wmark(32'h00FF_FFFF, "largest watermark");
  rw_clear_cause("W1C under the largest watermark");

  // Empty ring, then the record ring disabled at watermark 0
  rw_consume(12, "consumed to empty");
  rw_set_wmark(0, "watermark 0 with the ring empty");
  rw_clear_cause("W1C at watermark 0, set again");
  reg_write(16'h500, 32'(ST_REC_PART) << 5);
  st_rec_on = 1'b0;
  rw_clear_cause("record ring disabled");

  last = hly_model_stash_count() - 1;
  st_check_records(0, last, "rec_wmark");
  st_check_ring(0, 0, int'(hly_model_stash_ring(0, RING_FILL)), "rec_wmark");
  st_check_errlog("rec_wmark");
endtask

initial begin
  if (test_selected("stash_rec_wmark")) begin
    wait_ready();
    test_stash_rec_wmark();
    st_finish_report();
    finish_test();
  end
end
