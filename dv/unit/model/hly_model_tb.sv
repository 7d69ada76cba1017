// ============================================================================
// hly_model_tb.sv : directed checks of the reference model
// ============================================================================

module hly_model_tb;
  import hly_model_pkg::*;
  import hly_mem_img_pkg::mem_fill_byte;

  int errors = 0;
  int checks = 0;

  // ==========================================================================
  // Check helpers
  // ==========================================================================

  function automatic void expect_eq(string what, longint got, longint want);
    checks++;
    if (got != want) begin
      errors++;
      $error("%s: got %0d (0x%0h), expected %0d (0x%0h)", what, got, got, want, want);
    end
  endfunction

  // A model check result: 0 accepted, 1 refused
  function automatic void expect_verdict(string what, int got, int want);
    checks++;
    if (got != want) begin
      errors++;
      $error("%s: model %s, expected %s (%s)", what, got ? "refused" : "accepted",
             want ? "refused" : "accepted", hly_model_msg());
    end
  endfunction

  function automatic logic [255:0] pattern(int seed);
    logic [255:0] data;
    for (int k = 0; k < 32; k++) data[8*k+:8] = 8'(seed * 37 + k * 11 + 1);
    return data;
  endfunction

  function automatic logic [255:0] fill_beat(longint addr);
    logic [255:0] data;
    for (int k = 0; k < 32; k++) data[8*k+:8] = mem_fill_byte(40'(addr + k));
    return data;
  endfunction

  function automatic void set_window(int w, int ctrl, int base, int limit, int remap);
    expect_eq($sformatf("win%0d ctrl", w), hly_model_apb_write('h100 + 16 * w, ctrl, 'hF, 0), 0);
    expect_eq($sformatf("win%0d base", w), hly_model_apb_write('h104 + 16 * w, base, 'hF, 0), 0);
    expect_eq($sformatf("win%0d limit", w), hly_model_apb_write('h108 + 16 * w, limit, 'hF, 0), 0);
    expect_eq($sformatf("win%0d remap", w), hly_model_apb_write('h10C + 16 * w, remap, 'hF, 0), 0);
  endfunction

  function automatic void commit();
    expect_eq("commit", hly_model_apb_write('h00C, 1, 'hF, 0), 0);
    hly_model_commit_done();
  endfunction

  // One 32-byte INCR beat write, completed at b_cycle
  function automatic longint write_line(longint addr, int len, int seed, longint aw_cycle);
    longint handle;
    handle = hly_model_aw(0, 1, addr, len, 5, 1, 0, 0, aw_cycle);
    for (int beat = 0; beat <= len; beat++) begin
      hly_model_w_beat(handle, pattern(seed + beat), 32'hFFFF_FFFF, beat == len);
    end
    hly_model_w_end(handle);
    return handle;
  endfunction

  function automatic int read_beat(longint addr, logic [255:0] data, int resp, longint cycle);
    longint handle;
    int verdict;
    handle  = hly_model_ar(1, 2, addr, 0, 5, 1, 0, 0, cycle);
    verdict = hly_model_r_beat(handle, 0, data, resp, cycle + 10);
    hly_model_r_end(handle, cycle + 10);
    return verdict;
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================

  initial begin
    longint handle;
    longint h_first;
    longint h_second;
    int data;

    hly_model_reset();
    hly_model_config(8, 64);

    // Registers and commit
    set_window(0, 'h003, 'h001, 'h002, 'h100);
    set_window(1, 'h003, 'h002, 'h003, 'h200);
    set_window(2, 'h001, 'h030, 'h030, 'h300);
    set_window(3, 'h1003, 'h040, 'h040, 'h400);
    expect_eq("mode 3 refused", hly_model_apb_write('h100, 'h00F, 'hF, 0), 1);
    expect_eq("active read-only", hly_model_apb_write('h200, 'h001, 'hF, 0), 1);
    expect_eq("commit", hly_model_apb_write('h00C, 1, 'hF, 0), 0);
    expect_eq("pending", hly_model_commit_pending(), 1);
    expect_eq("shadow write while pending", hly_model_apb_write('h104, 'h5, 'hF, 0), 1);
    expect_eq("commit while pending", hly_model_apb_write('h00C, 1, 'hF, 0), 1);
    hly_model_commit_done();
    expect_eq("pending after swap", hly_model_commit_pending(), 0);
    void'(hly_model_apb_read('h20C, data));
    expect_eq("active remap", data, 'h100);
    expect_eq("strobed write", hly_model_apb_write('h13C, 'h00AB_CDEF, 'h1, 0), 0);
    void'(hly_model_apb_read('h13C, data));
    expect_eq("strobed remap", data, 'h4EF);
    expect_eq("restore remap", hly_model_apb_write('h13C, 'h400, 'hF, 0), 0);

    // Bandwidth settings, refused as a whole
    void'(hly_model_apb_read('h0C4, data));
    expect_eq("BW_CTRL reset", data, 0);
    expect_eq("BW_CTRL hard", hly_model_apb_write('h0C4, 'h0010_0A6A, 'hF, 0), 0);
    void'(hly_model_apb_read('h0C4, data));
    expect_eq("BW_CTRL readback", data, 'h0010_0A6A);
    expect_eq("BW_CTRL MODE 3", hly_model_apb_write('h0C4, 'h0010_0A6B, 'hF, 0), 1);
    expect_eq("BW_CTRL hard RATE 0", hly_model_apb_write('h0C4, 'h0010_0002, 'hF, 0), 1);
    expect_eq("BW_CTRL soft BURST 0", hly_model_apb_write('h0C4, 'h0000_0A69, 'hF, 0), 1);
    expect_eq("BW_CTRL off BURST 0", hly_model_apb_write('h0C8, 'h0000_0A68, 'hF, 0), 0);
    expect_eq("BW_CTRL soft RATE 0", hly_model_apb_write('h0CC, 'h0001_0001, 'hF, 0), 0);
    expect_eq("BW_CTRL byte 2 to BURST 0", hly_model_apb_write('h0C4, 'h0000_0000, 'h4, 0), 1);
    void'(hly_model_apb_read('h0C4, data));
    expect_eq("BW_CTRL kept", data, 'h0010_0A6A);
    expect_eq("BW_CTRL undefined bits", hly_model_apb_write('h0D0, 'hFC00_C000, 'hF, 0), 0);
    void'(hly_model_apb_read('h0D0, data));
    expect_eq("BW_CTRL undefined bits read 0", data, 0);
    expect_eq("MEM_RD_LINES read-only", hly_model_apb_write('hC00, 1, 'hF, 0), 1);
    expect_eq("MEM_WR_LINES read-only", hly_model_apb_write('hDEC, 1, 'hF, 0), 1);
    expect_eq("line counters not predicted", hly_model_apb_read('hC28, data), 0);
    hly_model_forget();
    void'(hly_model_apb_read('h0C4, data));
    expect_eq("BW_CTRL after reset", data, 0);
    set_window(0, 'h003, 'h001, 'h002, 'h100);
    set_window(1, 'h003, 'h002, 'h003, 'h200);
    set_window(2, 'h001, 'h030, 'h030, 'h300);
    set_window(3, 'h1003, 'h040, 'h040, 'h400);
    expect_eq("commit again", hly_model_apb_write('h00C, 1, 'hF, 0), 0);
    hly_model_commit_done();

    // Decode and translation
    expect_eq("translate w0", hly_model_translate('h00_0012_3456), 'h00_1002_3456);
    expect_eq("lowest window wins", hly_model_translate('h00_0022_0000), 'h00_1012_0000);
    expect_eq("second window", hly_model_translate('h00_0032_0000), 'h00_2012_0000);
    expect_eq("no window", hly_model_translate('h00_5000_0000), -1);

    // Slice hash
    expect_eq("slice of 0", hly_model_slice_of(0), 0);
    expect_eq("slice of 5", hly_model_slice_of(5), 5);
    expect_eq("slice of tag bit 0", hly_model_slice_of(longint'(1) << 9), 1);
    expect_eq("slice of tag bit 3", hly_model_slice_of(longint'(1) << 12), 1);
    expect_eq("slice of tag bit 2 and low 4", hly_model_slice_of((longint'(1) << 11) | 4), 0);

    // Unwritten memory reads its fill value
    expect_verdict("fill value", read_beat('h0010_0040, fill_beat('h1000_0040), RESP_OKAY, 10), 0);
    expect_verdict("wrong fill value", read_beat('h0010_0040, pattern(9), RESP_OKAY, 11), 1);

    // Write, then read after B
    handle = write_line('h0010_0000, 1, 100, 20);
    expect_verdict("B okay", hly_model_b(handle, RESP_OKAY, 30), 0);
    expect_verdict("read back beat 0", read_beat('h0010_0000, pattern(100), RESP_OKAY, 40), 0);
    expect_verdict("read back beat 1", read_beat('h0010_0020, pattern(101), RESP_OKAY, 40), 0);
    expect_verdict("stale after B", read_beat('h0010_0000, fill_beat('h1000_0000), RESP_OKAY, 41),
                   1);
    expect_verdict("read SLVERR", read_beat('h0010_0000, pattern(100), RESP_SLVERR, 42), 1);

    // A read that overlaps a write may see either value
    handle = write_line('h0010_0000, 0, 200, 100);
    expect_verdict("overlap old", read_beat('h0010_0000, pattern(100), RESP_OKAY, 120), 0);
    expect_verdict("overlap new", read_beat('h0010_0000, pattern(200), RESP_OKAY, 121), 0);
    expect_verdict("overlap other", read_beat('h0010_0000, pattern(7), RESP_OKAY, 122), 1);
    expect_verdict("B okay", hly_model_b(handle, RESP_OKAY, 150), 0);
    expect_verdict("old after B", read_beat('h0010_0000, pattern(100), RESP_OKAY, 160), 1);

    // Two overlapping writes leave either value
    h_first  = write_line('h0010_0000, 0, 300, 200);
    h_second = write_line('h0010_0000, 0, 400, 210);
    expect_verdict("B first", hly_model_b(h_first, RESP_OKAY, 260), 0);
    expect_verdict("B second", hly_model_b(h_second, RESP_OKAY, 250), 0);
    expect_verdict("race first", read_beat('h0010_0000, pattern(300), RESP_OKAY, 300), 0);
    expect_verdict("race second", read_beat('h0010_0000, pattern(400), RESP_OKAY, 301), 0);
    expect_verdict("race older", read_beat('h0010_0000, pattern(200), RESP_OKAY, 302), 1);
    handle = write_line('h0010_0000, 0, 500, 310);
    expect_verdict("B third", hly_model_b(handle, RESP_OKAY, 320), 0);
    expect_verdict("third only", read_beat('h0010_0000, pattern(300), RESP_OKAY, 330), 1);
    expect_verdict("third", read_beat('h0010_0000, pattern(500), RESP_OKAY, 331), 0);

    // Aliased windows see one line: MiB 1 of window 0 is MiB 0x101
    set_window(4, 'h003, 'h050, 'h050, 'h100);
    commit();
    expect_verdict("alias", read_beat('h0500_0000, pattern(500), RESP_OKAY, 340), 0);

    // Decode and burst errors
    expect_verdict("DECERR read", read_beat('h0600_0000, '0, RESP_DECERR, 400), 0);
    expect_verdict("OKAY for no window", read_beat('h0600_0000, '0, RESP_OKAY, 401), 1);
    handle = write_line('h0600_0000, 0, 1, 402);
    expect_verdict("DECERR write", hly_model_b(handle, RESP_DECERR, 410), 0);
    handle = hly_model_ar(0, 3, 'h0010_0FE0, 1, 5, 1, 0, 0, 420);
    expect_verdict("4 KiB crossing", hly_model_r_beat(handle, 0, '0, RESP_SLVERR, 430), 0);
    hly_model_r_end(handle, 431);
    handle = hly_model_ar(0, 3, 'h0010_0000, 2, 5, 2, 0, 0, 440);
    expect_verdict("WRAP of 3", hly_model_r_beat(handle, 0, '0, RESP_OKAY, 450), 1);
    hly_model_r_end(handle, 451);
    handle = hly_model_ar(0, 3, 'h0010_0010, 1, 5, 2, 0, 0, 460);
    expect_verdict("WRAP unaligned", hly_model_r_beat(handle, 0, '0, RESP_SLVERR, 470), 0);
    hly_model_r_end(handle, 471);
    handle = hly_model_aw(0, 3, 'h0010_0000, 0, 6, 1, 0, 0, 480);
    hly_model_w_beat(handle, '0, '1, 1);
    hly_model_w_end(handle);
    expect_verdict("size 64", hly_model_b(handle, RESP_OKAY, 490), 1);

    // Early WLAST writes the beats it got and answers SLVERR
    handle = hly_model_aw(0, 4, 'h0010_1000, 3, 5, 1, 0, 0, 500);
    hly_model_w_beat(handle, pattern(600), '1, 0);
    hly_model_w_beat(handle, pattern(601), '1, 1);
    hly_model_w_end(handle);
    expect_verdict("early WLAST", hly_model_b(handle, RESP_SLVERR, 510), 0);
    expect_verdict("early beat 1", read_beat('h0010_1020, pattern(601), RESP_OKAY, 520), 0);
    expect_verdict("missing beat 2", read_beat('h0010_1040, fill_beat('h1000_1040), RESP_OKAY, 521),
                   0);

    // FIXED beats are written in order
    handle = hly_model_aw(0, 5, 'h0010_2000, 2, 5, 0, 0, 0, 530);
    for (int beat = 0; beat < 3; beat++)
    hly_model_w_beat(handle, pattern(700 + beat), '1, beat == 2);
    hly_model_w_end(handle);
    expect_verdict("FIXED B", hly_model_b(handle, RESP_OKAY, 540), 0);
    expect_verdict("FIXED last beat", read_beat('h0010_2000, pattern(702), RESP_OKAY, 550), 0);
    expect_verdict("FIXED earlier beat", read_beat('h0010_2000, pattern(700), RESP_OKAY, 551), 1);

    // Uncached window with memory errors
    hly_model_mem_rd_err('h3000_0000, 'h3000_0FFF, RESP_SLVERR);
    hly_model_mem_wr_err('h3000_1000, 'h3000_1FFF, RESP_DECERR);
    expect_verdict("uncached read error", read_beat('h0300_0000, '0, RESP_SLVERR, 600), 0);
    expect_verdict("uncached read okay", read_beat('h0300_0000, '0, RESP_OKAY, 601), 1);
    expect_verdict("uncached clean read", read_beat(
                   'h0300_2000, fill_beat('h3000_2000), RESP_OKAY, 602), 0);
    handle = write_line('h0300_1000, 0, 1, 610);
    expect_verdict("uncached write error", hly_model_b(handle, RESP_DECERR, 620), 0);
    handle = write_line('h0300_1000, 0, 1, 630);
    expect_verdict("uncached write okay", hly_model_b(handle, RESP_OKAY, 640), 1);

    // Poison in a cacheable window
    hly_model_mem_rd_err('h1000_8000, 'h1000_8FFF, RESP_DECERR);
    expect_verdict("poisoned read", read_beat('h0010_8000, '0, RESP_SLVERR, 700), 0);
    expect_verdict("poisoned read okay", read_beat(
                   'h0010_8000, fill_beat('h1000_8000), RESP_OKAY, 701), 1);
    handle = write_line('h0010_8040, 1, 800, 710);
    expect_verdict("full-line write", hly_model_b(handle, RESP_OKAY, 720), 0);
    expect_verdict("after full write okay", read_beat('h0010_8040, pattern(800), RESP_OKAY, 730),
                   0);
    expect_verdict("after full write slverr", read_beat('h0010_8040, '0, RESP_SLVERR, 731), 0);
    expect_verdict("after full write stale", read_beat('h0010_8040, pattern(1), RESP_OKAY, 732), 1);

    // Consume in a discard window
    handle = write_line('h0400_0000, 1, 900, 800);
    expect_verdict("discard write", hly_model_b(handle, RESP_OKAY, 810), 0);
    expect_verdict("partial read", read_beat('h0400_0000, pattern(901), RESP_OKAY, 820), 1);
    expect_verdict("partial read", read_beat('h0400_0000, pattern(900), RESP_OKAY, 821), 0);
    handle = hly_model_ar(2, 1, 'h0400_0000, 1, 5, 1, 0, 0, 830);
    expect_verdict("consume beat 0", hly_model_r_beat(handle, 0, pattern(1), RESP_OKAY, 840), 1);
    expect_verdict("consume beat 1", hly_model_r_beat(handle, 1, pattern(901), RESP_OKAY, 841), 0);
    hly_model_r_end(handle, 841);
    expect_verdict("consumed line", read_beat('h0400_0000, pattern(3), RESP_OKAY, 850), 0);

    // Commit held transactions decode under the new table
    set_window(1, 'h003, 'h002, 'h003, 'h280);
    expect_eq("commit", hly_model_apb_write('h00C, 1, 'hF, 0), 0);
    expect_eq("changed window", hly_model_translate('h00_0032_0000), 'h00_2812_0000);
    expect_eq("unchanged window", hly_model_translate('h00_0012_0000), 'h00_1002_0000);
    hly_model_commit_done();
    expect_eq("after swap", hly_model_translate('h00_0032_0000), 'h00_2812_0000);

    // A transaction on the edge of the COMMIT access is still under the old table
    set_window(1, 'h003, 'h002, 'h003, 'h290);
    expect_eq("commit at 900", hly_model_apb_write('h00C, 1, 'hF, 900), 0);
    handle = write_line('h0032_0000, 0, 1000, 900);
    expect_verdict("same edge B", hly_model_b(handle, RESP_OKAY, 905), 0);
    expect_verdict("same edge old table", read_beat('h0032_0000, pattern(1000), RESP_OKAY, 906), 1);
    hly_model_commit_done();
    set_window(5, 'h003, 'h081, 'h081, 'h281);
    commit();
    expect_verdict("same edge wrote old table", read_beat('h0812_0000, pattern(1000), RESP_OKAY, 910
                   ), 0);

    // Write-back errors leave the written bytes undefined
    hly_model_mem_wr_err('h1000_9000, 'h1000_90FF, RESP_SLVERR);
    handle = write_line('h0010_9040, 0, 1100, 950);
    expect_verdict("write-back error B", hly_model_b(handle, RESP_OKAY, 960), 0);
    expect_verdict("lost bytes", read_beat('h0010_9040, pattern(3), RESP_OKAY, 970), 0);
    expect_verdict("untouched line", read_beat('h0010_9100, pattern(3), RESP_OKAY, 971), 1);

    // A partial write to a poisoned line is answered OKAY
    handle = hly_model_aw(3, 9, 'h0010_8010, 0, 2, 1, 0, 0, 980);
    hly_model_w_beat(handle, pattern(1200), 32'h0001_0000, 1);
    hly_model_w_end(handle);
    expect_verdict("partial poisoned write", hly_model_b(handle, RESP_OKAY, 990), 0);
    expect_verdict("still poisoned", read_beat('h0010_8000, '0, RESP_OKAY, 995), 1);
    handle = hly_model_aw(3, 9, 'h0010_8020, 0, 2, 1, 0, 0, 996);
    hly_model_w_beat(handle, pattern(1201), 32'h0001_0000, 1);
    hly_model_w_end(handle);
    expect_verdict("partial poisoned write SLVERR", hly_model_b(handle, RESP_SLVERR, 997), 1);

    // No window wins over an illegal burst, and burst type 3 is illegal
    handle = hly_model_ar(0, 3, 'h0600_0FE0, 1, 5, 1, 0, 0, 1000);
    expect_verdict("DECERR over crossing", hly_model_r_beat(handle, 0, '0, RESP_SLVERR, 1001), 1);
    expect_verdict("DECERR over crossing", hly_model_r_beat(handle, 0, '0, RESP_DECERR, 1001), 0);
    hly_model_r_end(handle, 1002);
    handle = hly_model_ar(0, 3, 'h0010_0000, 0, 5, 3, 0, 0, 1003);
    expect_verdict("burst type 3", hly_model_r_beat(handle, 0, '0, RESP_SLVERR, 1004), 0);
    hly_model_r_end(handle, 1005);

    // In the cycle after the COMMIT write either table may decode
    handle = write_line('h0032_0040, 0, 1300, 1010);
    expect_verdict("before recommit", hly_model_b(handle, RESP_OKAY, 1015), 0);
    set_window(1, 'h003, 'h002, 'h003, 'h2A0);
    expect_eq("commit at 1020", hly_model_apb_write('h00C, 1, 'hF, 1020), 0);
    expect_verdict("next cycle old table", read_beat('h0032_0040, pattern(1300), RESP_OKAY, 1021),
                   0);
    expect_verdict("next cycle new table", read_beat(
                   'h0032_0040, fill_beat('h2A12_0040), RESP_OKAY, 1021), 0);
    expect_verdict("next cycle neither", read_beat('h0032_0040, pattern(9), RESP_OKAY, 1021), 1);
    expect_verdict("two cycles on", read_beat('h0032_0040, pattern(1300), RESP_OKAY, 1022), 1);
    handle = write_line('h0032_0080, 0, 1400, 1021);
    expect_verdict("next cycle write", hly_model_b(handle, RESP_OKAY, 1030), 0);
    hly_model_commit_done();
    expect_verdict("weak new location", read_beat('h0032_0080, pattern(1400), RESP_OKAY, 1040), 0);
    expect_verdict("weak new location old", read_beat(
                   'h0032_0080, fill_beat('h2A12_0080), RESP_OKAY, 1041), 0);
    set_window(5, 'h003, 'h081, 'h081, 'h291);
    commit();
    expect_verdict("weak old location", read_beat('h0812_0080, pattern(1400), RESP_OKAY, 1050), 0);
    expect_verdict("weak old location old", read_beat(
                   'h0812_0080, fill_beat('h2912_0080), RESP_OKAY, 1051), 0);

    $display("model checks: %0d, errors: %0d", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
