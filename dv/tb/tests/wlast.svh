// ============================================================================
// wlast.svh : early and late WLAST followed by normal traffic
// ============================================================================

// One port: an early WLAST, then normal writes and reads, then a late WLAST,
// then normal writes and reads again. Each transaction waits for the previous
// one, except that the normal write right after each faulty one is queued
// behind it, so that its W beats follow the faulty beats directly.
task automatic wlast_port(int h, addr_t base, bit check_log);
  hly_axi_txn faulty;
  hly_axi_txn next_write;
  hly_axi_txn other_write;
  hly_axi_txn reader;
  dt_expect expected;
  string what;

  for (int round = 0; round < 2; round++) begin
    bit late = (round == 1);
    addr_t area = base + addr_t'(round) * 'h400;
    what = $sformatf("host %0d %s WLAST", h, late ? "late" : "early");
    if (check_log) dt_errlog_clear();

    // AWLEN 3 over two lines, WLAST on beat 2 or beyond beat 3
    faulty = dt_write_txn(area, 3, 5, BURST_INCR, 5, 0);
    dt_set_wlast(faulty, late ? 6 : 3);
    next_write  = dt_write_txn(area + 'h100, 1, 5, BURST_INCR, 5, 0);
    other_write = dt_write_txn(area + 'h1C0, 3, 3, BURST_INCR, 9, 30);
    host_push(h, faulty);
    host_push(h, next_write);
    host_push(h, other_write);
    dt_wait_done(faulty, 20_000, what);
    dt_wait_done(next_write, 20_000, {what, ", next write"});
    dt_wait_done(other_write, 20_000, {what, ", write of another ID"});
    dt_check_bresp(faulty, 2'b10, what);
    dt_check_bresp(next_write, 2'b00, {what, ", next write"});
    dt_check_bresp(other_write, 2'b00, {what, ", write of another ID"});
    if (next_write.t_done < faulty.t_done) begin
      tb_fail($sformatf("%s: B of a later write of the same ID came first", what));
    end
    dt_apply_write(faulty);
    dt_apply_write(next_write);
    dt_apply_write(other_write);
    if (check_log) dt_errlog_expect(int'(ERR_WLAST), h, what);

    // Every line touched, and the lines around them, read back
    reader   = make_burst(1'b0, area, 8'd15, 3'd5, BURST_INCR, 6'd5);
    expected = dt_snapshot(reader);
    host_push(h, reader);
    dt_wait_done(reader, 20_000, {what, ", read back"});
    void'(dt_check_read(reader, expected, 2'b00, {what, ", read back of the faulty write"}));

    // Narrow and wrapping traffic on the same port afterwards
    for (int i = 0; i < 6; i++) begin
      hly_axi_txn writer;
      writer = dt_write_txn(area + 'h200 + addr_t'(i * 'h20), 3, i % 4,
                            (i % 2) ? BURST_WRAP : BURST_INCR, i, 40);
      if (writer.burst == BURST_WRAP) writer.addr = writer.addr & ~addr_t'((4 << (i % 4)) - 1);
      host_push(h, writer);
      dt_wait_done(writer, 20_000, {what, ", following write"});
      dt_check_bresp(writer, 2'b00, {what, ", following write"});
      dt_apply_write(writer);
    end
    reader   = make_burst(1'b0, area + 'h200, 8'd7, 3'd5, BURST_INCR, 6'd3);
    expected = dt_snapshot(reader);
    host_push(h, reader);
    dt_wait_done(reader, 20_000, {what, ", following read"});
    void'(dt_check_read(reader, expected, 2'b00, {what, ", following read"}));
  end
endtask

task automatic test_wlast();
  logic [31:0] value;
  dt_set_window(0, win_ctrl(1'b1, 0, 1'b0, 0, 1'b0, 1'b0), 20'h001, 20'h001, 20'h101);
  commit_windows(10_000);
  hosts_backpressure(60, 60);

  // Every port in turn, then all ports together with late W data
  for (int h = 0; h < HOSTS; h++) wlast_port(h, 40'h00_0010_0000 + addr_t'(h) * 'h1000, 1'b1);
  hosts_late_w(50, 40);
  fork
    wlast_port(0, 40'h00_0010_8000, 1'b0);
    wlast_port(1, 40'h00_0010_9000, 1'b0);
    wlast_port(2, 40'h00_0010_A000, 1'b0);
    wlast_port(3, 40'h00_0010_B000, 1'b0);
  join
  reg_read(16'h020, value);
  if (!value[ERR_WLAST])
    tb_fail($sformatf("INT_CAUSE 0x%08h lacks ERR_WLAST after the last round", value));
endtask

initial begin
  if (test_selected("wlast")) begin
    wait_ready();
    test_wlast();
    finish_test();
  end
end
