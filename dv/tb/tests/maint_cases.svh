// ============================================================================
// maint_cases.svh : commit cleans, busy register writes and walk starvation
// ============================================================================

// ----------------------------------------------------------------------------
// Several windows made uncached by one commit
// ----------------------------------------------------------------------------

// Host MiB, translated MiB and size of windows 0 to 3. Window 2 wraps
// through the top of the translated space to MiB 0. Window 3 stays cacheable.
localparam int MK_WINDOWS = 4;
localparam logic [19:0] MK_BASE[MK_WINDOWS] = '{20'h010, 20'h011, 20'h013, 20'h015};
localparam logic [19:0] MK_REMAP[MK_WINDOWS] = '{20'h110, 20'h200, 20'hFFFFF, 20'h300};
localparam int MK_MIB[MK_WINDOWS] = '{1, 2, 2, 1};

function automatic addr_t mk_host(int w, int mib, int line);
  return {MK_BASE[w] + 20'(mib), 20'(64 * line)};
endfunction

task automatic mk_windows(bit [MK_WINDOWS-1:0] cacheable);
  for (int w = 0; w < MK_WINDOWS; w++) begin
    set_window(w, win_ctrl(cacheable[w], 0, 1'b0, 0, 1'b0, 1'b0), MK_BASE[w],
               MK_BASE[w] + 20'(MK_MIB[w] - 1), MK_REMAP[w]);
  end
endtask

task automatic test_maint_commit_multi();
  hly_axi_txn txn;
  addr_t kept_lines[$];
  addr_t kept_hosts[$];
  addr_t cleaned_hosts[$];
  logic [31:0] cause;
  longint hits;
  longint misses;
  int line;

  // Sixteen dirty lines in every MiB of every window
  mk_windows('1);
  commit_windows(10_000);
  for (int w = 0; w < MK_WINDOWS; w++) begin
    for (int mib = 0; mib < MK_MIB[w]; mib++) begin
      for (int i = 0; i < 16; i++) begin
        line = pick(0, 1023) * 16 + i;
        txn  = make_burst(1'b1, mk_host(w, mib, line), 8'd1, 3'd5, BURST_INCR, 6'(i % 8));
        if (i % 4 == 0) txn.wstrb[1] = txn.wstrb[1] & STRB_W'($urandom);
        host_push(i % HOSTS, txn);
        if (w == 3) begin
          kept_hosts.push_back(txn.addr);
          kept_lines.push_back({MK_REMAP[w] + 20'(mib), 20'(64 * line)});
        end else begin
          cleaned_hosts.push_back(txn.addr);
        end
      end
    end
  end
  hosts_wait_idle(100_000);

  // Windows 0 to 2 become uncached in one commit, and window 4 is enabled
  // uncached with its limit below its base, so it hits nothing
  reg_write(16'h020, MC_MAINT_DONE);
  mk_windows(4'b1000);
  set_window(4, win_ctrl(1'b0, 0, 1'b0, 0, 1'b0, 1'b0), 20'h031, 20'h030, 20'h400);
  commit_windows(200_000);

  // Uncached reads see every line written before, checked by the model
  foreach (cleaned_hosts[i]) begin
    while (host_queued(i % HOSTS) >= 4) @(posedge clk);
    txn = make_burst(1'b0, cleaned_hosts[i], 8'd1, 3'd5, BURST_INCR, 6'(i % 8));
    host_push(i % HOSTS, txn);
  end
  hosts_wait_idle(200_000);

  // Window 3 was not cleaned
  if (md_bytes_in_memory(kept_lines) != 0) tb_fail("commit wrote back lines of a cacheable window");
  md_read_part(kept_hosts, 0, hits, misses);
  $display("commit_multi: lines of the cacheable window read again, %0d hits, %0d misses", hits,
           misses);
  if (misses != 0) tb_fail($sformatf("commit dropped %0d lines of a cacheable window", misses));
  reg_read(16'h020, cause);
  if (cause[17]) tb_fail("MAINT_DONE set by the commit's clean-invalidate");
  $display("commit_multi: %0d lines read uncached, %0d bytes checked", cleaned_hosts.size(),
           hly_model_stat(STAT_BYTES_CHECKED));
endtask

// ----------------------------------------------------------------------------
// Commit to uncached in the middle of traffic to the window
// ----------------------------------------------------------------------------

bit mk_traffic_on = 1'b0;

task automatic mk_traffic(int h);
  hly_axi_txn txn;
  while (mk_traffic_on) begin
    while (host_queued(h) >= 4) @(posedge clk);
    txn = random_burst(pick(0, 1), MD_HOST, MD_HOST + 'hFFFF, FAULT_NONE);
    host_push(h, txn);
  end
endtask

// Hosts 1 to 3 read and write 64 KiB of window 0 before, during and after a
// commit that makes it uncached. The drain completes the cached transactions,
// the commit's clean writes their lines back, and the held ones run uncached.
// Host 0 then reads the whole area uncached.
task automatic test_maint_commit_race();
  hly_axi_txn txn;
  md_window(1);
  hosts_backpressure(90, 90);
  hosts_outstanding(16, 16);
  mk_traffic_on = 1'b1;
  fork
    mk_traffic(1);
    mk_traffic(2);
    mk_traffic(3);
    begin
      wait_cycles(3000);
      set_window(0, win_ctrl(1'b0, 0, 1'b0, 0, 1'b0, 1'b0), 20'h010, 20'h010, 20'h110);
      commit_windows(200_000);
      wait_cycles(1500);
      mk_traffic_on = 1'b0;
    end
  join
  hosts_wait_idle(200_000);
  for (addr_t offset = 0; offset < 'h1_0000; offset += 'h800) begin
    txn = make_burst(1'b0, MD_HOST + offset, 8'd63, 3'd5, BURST_INCR, 6'd0);
    host_push(0, txn);
  end
  hosts_wait_idle(200_000);
  $display("commit_race: %0d uncached and %0d other transactions, %0d bytes checked",
           hly_model_stat(STAT_UNCACHED), hly_model_stat(STAT_READS) + hly_model_stat(STAT_WRITES),
           hly_model_stat(STAT_BYTES_CHECKED));
endtask

// ----------------------------------------------------------------------------
// Register writes while the engine is busy
// ----------------------------------------------------------------------------

// The running operation keeps the command and range of its START: a new
// range and a MAINT_CMD write without START change only the registers
task automatic test_maint_regs_busy();
  addr_t first_range[$];
  addr_t second_range[$];
  addr_t hosts[$];
  logic [31:0] value;
  logic err;
  longint started;
  longint done;
  longint hits;
  longint misses;
  md_window(1);
  for (int i = 0; i < 64; i++) begin
    first_range.push_back(MD_XLATE + 64 * i);
    second_range.push_back(MD_XLATE + 'h8000 + 64 * i);
  end
  foreach (first_range[i]) md_write_line(i % HOSTS, first_range[i], i % 2);
  foreach (second_range[i]) md_write_line(i % HOSTS, second_range[i], i % 2);
  hosts_wait_idle(100_000);

  mc_maint_range(first_range[0], first_range[63] + 63);
  mc_maint_start(MC_CLEAN, MC_RANGE, 0, started);
  mc_maint_range(second_range[0], second_range[63] + 63);
  mc_apb_write(16'h700, mc_cmd(MC_CLEAN_INV, MC_ALL, 0) & 32'h7FFF_FFFF, err);
  if (err !== 1'b0) tb_fail("MAINT_CMD write without START refused while busy");
  reg_read(16'h714, value);
  if (!value[0]) tb_fail("operation over before the register writes, no check made");
  mc_maint_wait(100_000, done);
  reg_read(16'h704, value);
  if (value !== {second_range[0][31:6], 6'd0}) begin
    tb_fail($sformatf("MAINT_START_LO reads 0x%08h after the write while busy", value));
  end
  reg_read(16'h700, value);
  if (value[6:0] !== 7'(mc_cmd(MC_CLEAN_INV, MC_ALL, 0))) begin
    tb_fail($sformatf("MAINT_CMD reads 0x%08h after the write while busy", value));
  end

  md_lines_in_memory(first_range, "regs_busy, the started range");
  if (md_bytes_in_memory(second_range) != 0) tb_fail("the range written while busy was cleaned");
  md_hosts(first_range, MD_HOST, MD_XLATE, hosts);
  md_read_part(hosts, 0, hits, misses);
  if (misses != 0) tb_fail($sformatf("the clean dropped %0d lines", misses));
  md_hosts(second_range, MD_HOST, MD_XLATE, hosts);
  md_read_part(hosts, 0, hits, misses);
  if (misses != 0) tb_fail($sformatf("%0d lines outside the started range dropped", misses));
endtask

// ----------------------------------------------------------------------------
// Walks beside saturating traffic
// ----------------------------------------------------------------------------

bit ma_walking = 1'b0;

task automatic ma_traffic(int h);
  hly_axi_txn txn;
  while (ma_walking) begin
    while (host_queued(h) >= 8) @(posedge clk);
    txn = random_burst(pick(0, 1), MD_HOST, MD_HOST + 'h1_FFFF, FAULT_NONE);
    host_push(h, txn);
  end
endtask

// Every host keeps 64 transactions open on one window's lines while a
// whole-cache clean runs, with the longest and the shortest age limit. The
// walk must end, and traffic must go on during it.
task automatic test_maint_age();
  longint started;
  longint done;
  longint before_done;
  longint during;
  md_window(1);
  hosts_outstanding(64, 64);
  hosts_backpressure(100, 100);
  hosts_gaps(0, 0);
  for (int round = 0; round < 2; round++) begin
    int age = (round == 0) ? 255 : 1;
    reg_write(16'h010, 32'(age));
    md_fill(MD_XLATE, 'h2_0000);
    ma_walking = 1'b1;
    fork
      ma_traffic(0);
      ma_traffic(1);
      ma_traffic(2);
      ma_traffic(3);
      begin
        wait_cycles(500);
        before_done = g_host[0].u_host.reads_done + g_host[0].u_host.writes_done;
        mc_maint_start(MC_CLEAN, MC_ALL, 0, started);
        mc_maint_done(400_000, done);
        during = g_host[0].u_host.reads_done + g_host[0].u_host.writes_done - before_done;
        ma_walking = 1'b0;
      end
    join
    hosts_wait_idle(400_000);
    $display(
        "maint_age: AGE_LIMIT %0d, whole-cache clean took %0d cycles, host 0 finished %0d transactions meanwhile",
        age, done - started, during);
    if (during == 0) tb_fail($sformatf("AGE_LIMIT %0d: traffic stopped during the walk", age));
  end
  reg_write(16'h010, 32'd64);
endtask

initial begin
  if (test_selected("maint_commit_multi")) begin
    wait_ready();
    mem_write_checks_on();
    test_maint_commit_multi();
    mc_clean_all_check("maint_commit_multi");
    finish_test();
  end
  if (test_selected("maint_commit_race")) begin
    wait_ready();
    mem_write_checks_on();
    test_maint_commit_race();
    mc_clean_all_check("maint_commit_race");
    finish_test();
  end
  if (test_selected("maint_regs_busy")) begin
    wait_ready();
    mem_write_checks_on();
    test_maint_regs_busy();
    mc_clean_all_check("maint_regs_busy");
    finish_test();
  end
  if (test_selected("maint_age")) begin
    wait_ready();
    mem_write_checks_on();
    test_maint_age();
    mc_clean_all_check("maint_age");
    finish_test();
  end
end
