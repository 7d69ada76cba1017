// ============================================================================
// partition_masks.svh : random traffic through partitions with disjoint masks
// ============================================================================

// Window w is host MiB 0x010 + w, translated to 0x110 + w, in partition
// PM_PART[w]. Partitions 3 and 4 have empty masks. Window 4 is non-temporal
// and window 6 consumes the lines that whole-line reads take.
localparam int PM_WINDOWS = 7;
localparam addr_t PM_BASE = 40'h00_0100_0000;
localparam int PM_PART[PM_WINDOWS] = '{0, 1, 2, 3, 4, 5, 6};
localparam addr_t PM_BYTES[PM_WINDOWS] = '{
    'h4_0000,
    'h4_0000,
    'h2_0000,
    'h1_0000,
    'h1_0000,
    'h4_0000,
    'h8000
};

bit pm_traffic_done = 1'b0;

task automatic pm_windows();
  for (int w = 0; w < PM_WINDOWS; w++) begin
    set_window(w, win_ctrl(1'b1, 0, 1'b0, PM_PART[w], w == 4, w == 6), 20'h010 + 20'(w),
               20'h010 + 20'(w), 20'h110 + 20'(w));
  end
  commit_windows(10_000);
endtask

task automatic pm_host(int h, int count);
  hly_axi_txn txn;
  int w;
  addr_t low;
  for (int i = 0; i < count; i++) begin
    while (host_queued(h) >= 4) @(posedge clk);
    w   = pick(0, PM_WINDOWS - 1);
    low = PM_BASE + addr_t'(w) * 40'h10_0000;
    txn = random_burst(pick(0, 1), low, low + PM_BYTES[w] - 1, FAULT_NONE);
    host_push(h, txn);
  end
endtask

// Occupancy checks while the traffic runs
task automatic pm_watch();
  int round = 0;
  while (!pm_traffic_done) begin
    wait_cycles(2000);
    mc_occupancy($sformatf("during traffic, check %0d", round++));
  end
endtask

task automatic test_partition_masks();
  logic [15:0] masks[MC_PARTS];
  mc_count_t counts[MC_PARTS];
  int txns = 600;
  void'($value$plusargs("TXNS=%d", txns));

  masks = '{16'h000F, 16'h00F0, 16'h0100, 16'h0000, 16'h0000, 16'h3000, 16'h0600, 16'h0000};
  mc_set_masks(masks);
  for (int p = 0; p < MC_PARTS; p++) mc_reach[p] = 0;
  for (int w = 0; w < PM_WINDOWS; w++) mc_reach[PM_PART[w]] = longint'(PM_BYTES[w] / 64);
  pm_windows();
  mem_write_checks_on();
  hosts_backpressure(80, 80);
  hosts_outstanding(16, 16);

  fork
    begin
      fork
        pm_host(0, txns);
        pm_host(1, txns);
        pm_host(2, txns);
        pm_host(3, txns);
      join
      hosts_wait_idle(200_000);
      pm_traffic_done = 1'b1;
    end
    pm_watch();
  join

  // Every partition saw traffic, and the empty ones missed every time
  mc_snapshot(counts);
  mc_check_occupancy(counts, "after traffic");
  for (int w = 0; w < PM_WINDOWS; w++) begin
    int p = PM_PART[w];
    $display("partition %0d (mask 0x%04h): occupancy %0d, %0d hits, %0d misses", p, masks[p],
             counts[p].occ, counts[p].hit, counts[p].miss);
    if (counts[p].hit + counts[p].miss == 0) tb_fail($sformatf("partition %0d saw no lookup", p));
    if (masks[p] == 0 && counts[p].hit != 0) begin
      tb_fail($sformatf("partition %0d has an empty mask and %0d hits", p, counts[p].hit));
    end
    if (masks[p] != 0 && counts[p].occ == 0) begin
      tb_fail($sformatf("partition %0d holds no line after its traffic", p));
    end
  end

  $display("partition_masks: %0d consumes", hly_model_stat(STAT_CONSUMES));
  if (hly_model_stat(STAT_CONSUMES) == 0) tb_fail("no whole-line read consumed a line");
  mc_clean_all_check("partition_masks");
  mc_occupancy("after the whole-cache clean");
endtask

initial begin
  if (test_selected("partition_masks")) begin
    wait_ready();
    test_partition_masks();
    finish_test();
  end
end
