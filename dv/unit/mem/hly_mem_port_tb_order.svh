// ============================================================================
// hly_mem_port_tb_order.svh : service order tracking and phases
// ============================================================================

  // ==========================================================================
  // Requests in and out
  // ==========================================================================

  function automatic la_t block_of_line(la_t la);
    return la & ~la_t'(3);
  endfunction

  function automatic void order_wb_add(int s, hly_mem_wr_t req);
    int  handle;
    la_t block;
    handle = next_handle++;
    block  = block_of_line(req.la);
    if (!block_key.exists(block)) begin
      block_key[block]   = next_handle++;
      block_alive[block] = 0;
    end
    block_alive[block]++;
    wb_handle[req.la] = handle;
    wb_calm[handle] = cycle;
    wb_settled[handle] = 1'b0;
    wr_order.add(handle, block_key[block], "wb", $sformatf("line 0x%0h of slice %0d", req.la, s),
                 req.iso, req.part, cycle);
  endfunction

  function automatic void order_wb_retire(la_t la);
    int  handle;
    la_t block;
    if (!wb_handle.exists(la)) return;
    handle = wb_handle[la];
    block  = block_of_line(la);
    wr_order.retire(handle);
    wb_handle.delete(la);
    wb_calm.delete(handle);
    wb_settled.delete(handle);
    block_alive[block]--;
    if (block_alive[block] == 0) begin
      block_alive.delete(block);
      block_key.delete(block);
    end
  endfunction

  function automatic void order_wb_issue();
    int  handles[$];
    la_t la;
    for (int n = 0; n <= int'(awlen); n++) begin
      la = la_t'(awaddr >> LINE_OFF_W) + la_t'(n);
      if (wb_handle.exists(la) && !wr_order.items[wb_handle[la]].issued) begin
        handles.push_back(wb_handle[la]);
      end
    end
    wb_bursts_out++;
    if (handles.size() != 0) begin
      errors += wr_order.issue(cycle, handles, $sformatf("AW 0x%0h len %0d", awaddr, awlen));
    end
  endfunction

  function automatic void order_fill_issue();
    int  handles[$];
    int  handle;
    la_t la;
    for (int n = 0; n <= int'(arlen); n++) begin
      la = la_t'(araddr >> LINE_OFF_W) + la_t'(n);
      if (!fill_handle.exists(la)) continue;
      handle = fill_handle[la];
      handles.push_back(handle);
      fill_handle.delete(la);
      for (int s = 0; s < SERVED; s++) begin
        for (int i = 0; i < fill_wait[s].size(); i++) begin
          if (fill_wait[s][i] == handle) begin
            fill_wait[s].delete(i);
            break;
          end
        end
      end
    end
    fill_lines_out += int'(arlen) + 1;
    if (handles.size() == 0) return;
    errors += rd_order.issue(cycle, handles, $sformatf("AR 0x%0h len %0d", araddr, arlen));
    foreach (handles[i]) rd_order.retire(handles[i]);
  endfunction

  // The oldest piece of stream u not yet on AXI goes out
  function automatic void order_piece_issue(int u, bit write);
    int handle;
    int handles[$];
    order_ref order;
    if (unc_handles[u].size() == 0) begin
      fail($sformatf("stream %0d: piece on AXI that was never presented", u));
      return;
    end
    handle = unc_handles[u].pop_front();
    order  = write ? wr_order : rd_order;
    handles.push_back(handle);
    if (unc_handle_write[handle] != write) begin
      fail($sformatf("stream %0d: piece issued out of its stream's order", u));
    end else begin
      errors += order.issue(
          cycle,
          handles,
          $sformatf(
              "%s piece of stream %0d at 0x%0h",
              write ? "write" : "read",
              u,
              write ? awaddr : araddr)
      );
    end
    order.retire(handle);
    unc_handle_write.delete(handle);
  endfunction

  // ==========================================================================
  // Presence at the arbiters, once a cycle
  // ==========================================================================

  // A write-back line is known to sit in a closed slot once it has had the
  // coalescing wait and a margin for the input queues while no more lines were
  // alive than there are slots. A block's lines are known to share one slot
  // when they all settled without a break and reached the port within two
  // cycles of each other.
  function automatic void order_step();
    int handle;
    int key;
    int first;
    int last;
    bit certain;
    bit whole;
    bit congested;
    bit ids_free;
    int unsigned settle;
    order_ref order;

    wr_order.sample(cycle, bw_vec.wr_low, cfg.age_limit);
    rd_order.sample(cycle, bw_vec.rd_low, cfg.age_limit);

    // New requests
    for (int s = 0; s < SERVED; s++) begin
      if (wr_valid[s] && wr_ready[s]) order_wb_add(s, wr_req[s]);
      if (rd_valid[s] && !fill_handle.exists(rd_req[s].la)) begin
        handle = next_handle++;
        fill_handle[rd_req[s].la] = handle;
        fill_wait[s].push_back(handle);
        rd_order.add(handle, handle, "fill", $sformatf("fill 0x%0h of slice %0d", rd_req[s].la, s),
                     rd_req[s].iso, rd_req[s].part, cycle);
      end
    end
    for (int u = 0; u < UNC_STREAMS; u++) begin
      if (unc_valid[u] && !unc_shown[u]) begin
        handle = next_handle++;
        unc_shown[u] = 1'b1;
        unc_handles[u].push_back(handle);
        unc_handle_write[handle] = unc_req[u].write;
        order = unc_req[u].write ? wr_order : rd_order;
        order.add(
            handle, handle, "unc", $sformatf(
            "%s piece 0x%0h of stream %0d", unc_req[u].write ? "write" : "read", unc_req[u].addr, u
            ), unc_req[u].iso, unc_req[u].part, cycle);
      end
      if (unc_rd_outstanding[u] != 0) unc_rd_busy_at[u] = cycle;
      if (unc_wr_outstanding[u] != 0) unc_wr_busy_at[u] = cycle;
    end

    // Write-back lines
    congested = wb_handle.size() > SLOTS;
    settle = int'(cfg.coalesce_wait) + SETTLE_EXTRA;
    foreach (wb_handle[la]) begin
      handle = wb_handle[la];
      if (wb_settled[handle]) continue;
      if (congested) wb_calm[handle] = cycle + 1;
      else if (cycle - wb_calm[handle] >= longint'(settle)) wb_settled[handle] = 1'b1;
    end
    ids_free = wb_bursts_out + int'(ID_MARGIN) < int'(MEM_WR_IDS);
    foreach (block_key[block]) begin
      key = block_key[block];
      if (!wr_order.waiting(key)) continue;
      certain = 1'b0;
      whole = 1'b1;
      first = -1;
      last = -1;
      for (int k = 0; k < 4; k++) begin
        if (!wb_handle.exists(block + la_t'(k))) continue;
        handle = wb_handle[block+la_t'(k)];
        if (wb_settled[handle] && !wr_order.items[handle].issued) certain = 1'b1;
        if (!wb_settled[handle] || wb_calm[handle] != wr_order.items[handle].arrive) whole = 1'b0;
        if (first < 0 || wr_order.items[handle].arrive < first)
          first = wr_order.items[handle].arrive;
        if (wr_order.items[handle].arrive > last) last = wr_order.items[handle].arrive;
      end
      certain = certain && !wr_order.busy(key) && ids_free;
      wr_order.set_certain(key, certain);
      wr_order.set_whole(key, certain && whole && last - first <= 2);
    end

    // Stream heads, and fills while a fill ID is free
    for (int u = 0; u < UNC_STREAMS; u++) begin
      for (int i = 0; i < unc_handles[u].size(); i++) begin
        handle = unc_handles[u][i];
        if (unc_handle_write[handle]) begin
          certain = (i == 0) && unc_rd_outstanding[u] == 0 &&
              cycle - unc_rd_busy_at[u] >= longint'(QUIET_CYCLES);
          wr_order.set_certain(handle, certain);
        end else begin
          certain = (i == 0) && unc_wr_outstanding[u] == 0 &&
              cycle - unc_wr_busy_at[u] >= longint'(QUIET_CYCLES);
          rd_order.set_certain(handle, certain);
        end
      end
    end
    for (int s = 0; s < SERVED; s++) begin
      for (int i = 0; i < fill_wait[s].size(); i++) begin
        rd_order.set_certain(fill_wait[s][i],
                             (i == 0) && fill_lines_out + int'(ID_MARGIN) < int'(MEM_FILL_IDS));
      end
    end
  endfunction

  // ==========================================================================
  // Order phases
  // ==========================================================================

  localparam int unsigned LOW_SOFT = 4;
  localparam int unsigned LOW_HARD = 5;
  localparam int unsigned ORDER_COALESCE = 16;
  localparam int unsigned ORDER_AGE = 40;

  int unsigned unc_line_next[UNC_STREAMS];

  // One whole line on stream u, in a region of its own
  task automatic send_unc_line(int u, bit write, bit iso, int part);
    logic [PA_W-1:0] addr;
    addr = UNC_BASE + PA_W'(u) * 40'h100_0000 + 40'h8_0000 + PA_W'(64 * (unc_line_next[u] % 4096));
    unc_line_next[u]++;
    send_unc(u, write, addr, 5, 2, write ? '1 : '0, random_line(), iso, part);
  endtask

  // Until every waiting write-back is known to sit in a closed slot
  task automatic settle_wait();
    repeat (int'(cfg.coalesce_wait) + SETTLE_EXTRA + 16) @(posedge clk);
  endtask

  task automatic order_settings(int age);
    cfg.age_limit <= age_t'(age);
    cfg.coalesce_wait <= 8'(ORDER_COALESCE);
    repeat (2) @(posedge clk);
  endtask

  // A partition of the lower group, or one of those whose budgets are set
  // (the last two only in the random phase)
  function automatic int pick_part(int low_percent, int budgets = 2);
    if ($urandom_range(99) < low_percent) return LOW_SOFT + $urandom_range(budgets - 1);
    return $urandom_range(3);
  endfunction

  // Reads stay off the hard partition, whose reads would be held for long
  function automatic int read_part();
    int part;
    part = pick_part(40, 4);
    return (part == LOW_HARD) ? LOW_SOFT : part;
  endfunction

  function automatic bit one_in(int n);
    return $urandom_range(n - 1) == 0;
  endfunction

  // Up to two pieces a stream, read or write, of any class
  task automatic send_random_pieces();
    for (int u = 0; u < UNC_STREAMS; u++) begin
      for (int n = $urandom_range(2); n > 0; n--) begin
        if (one_in(2)) send_unc_line(u, 1'b1, one_in(3), pick_part(40, 4));
        else send_unc_line(u, 1'b0, one_in(3), read_part());
      end
    end
  endtask

  // Over-budget partitions: one soft with no refill, one hard whose write
  // count is first driven far below zero
  task automatic order_low_parts();
    set_bw(LOW_SOFT, BW_SOFT, 0, 1);
    set_bw(LOW_HARD, BW_HARD, 1, 1);
    for (int i = 0; i < 8; i++) send_wb(pick_line(), '1, random_line(), 1'b0, LOW_HARD);
    wait_drained();
  endtask

  // Write-backs and write pieces of both classes wait while AW is held and
  // W runs, then go out at full or partial rate. Pieces reach the arbiter at once and
  // lines only when their slots close, so in half the rounds the pieces come
  // after the lines have filled the AW queue. Odd rounds add a block whose
  // first line is isochronous and whose second is not.
  task automatic phase_aw_class();
    la_t lines[4];
    int  sent;
    order_settings(255);
    for (int round = 0; round < 24; round++) begin
      aw_hold = 1'b1;
      repeat (4) @(posedge clk);
      sent = 0;
      if (round % 2 == 1) begin
        void'(pick_block(lines));
        send_wb(lines[0], '1, random_line(), 1'b1, 0);
        send_wb(lines[1], random_mask(), random_line(), 1'b0, 1);
        sent = 2;
      end
      for (; sent < 6; sent++) begin
        send_wb(pick_line(), random_mask(), random_line(), one_in(3), $urandom_range(3));
      end
      if (round % 4 >= 2) settle_wait();
      for (int u = 0; u < UNC_STREAMS; u++) begin
        send_unc_line(u, 1'b1, one_in(3), $urandom_range(3));
        if (round % 3 == 0) send_unc_line(u, 1'b1, one_in(2), $urandom_range(3));
      end
      settle_wait();
      aw_hold = 1'b0;
      u_mem.set_ready_rate((round % 3 == 2) ? 30 : 100);
      wait_drained();
    end
    u_mem.set_ready_rate(100);
    errors += wr_order.require(
        '{
            "iso over normal",
            "wb over unc",
            "unc over wb",
            "slot with iso and normal lines over a lower request"
        }
    );
    $display("aw_class: done at cycle %0d", cycle);
  endtask

  // Over-budget write-backs and pieces wait beside normal ones. Some rounds
  // hold a block with a low and a normal line, or two low lines, and in some
  // the soft partition leaves or rejoins the lowest group while requests wait.
  task automatic phase_aw_budget();
    la_t lines  [4];
    int  sent;
    bit  toggle;
    order_settings(255);
    order_low_parts();
    for (int round = 0; round < 32; round++) begin
      aw_hold = 1'b1;
      repeat (4) @(posedge clk);
      sent = 0;
      if (round % 4 == 1) begin
        void'(pick_block(lines));
        send_wb(lines[0], '1, random_line(), 1'b0, LOW_SOFT);
        send_wb(lines[1], '1, random_line(), 1'b0, 1);
        sent = 2;
      end else if (round % 4 == 3) begin
        void'(pick_block(lines));
        send_wb(lines[2], '1, random_line(), 1'b1, LOW_HARD);
        send_wb(lines[3], '1, random_line(), 1'b0, LOW_SOFT);
        sent = 2;
      end
      for (; sent < 6; sent++) begin
        send_wb(pick_line(), random_mask(), random_line(), one_in(3), pick_part(50));
      end
      if (round % 4 >= 2) settle_wait();
      for (int u = 0; u < UNC_STREAMS; u++) send_unc_line(u, 1'b1, one_in(3), pick_part(50));
      settle_wait();
      if (round % 8 == 6) set_bw(LOW_SOFT, BW_OFF, 0, 1);
      if (round % 8 == 7) set_bw(LOW_SOFT, BW_SOFT, 0, 1);
      repeat (8) @(posedge clk);
      aw_hold = 1'b0;
      u_mem.set_ready_rate((round % 2 == 0) ? 30 : 100);
      toggle = (round % 8 == 4);
      fork
        begin
          for (int i = 0; i < 6 && toggle; i++) begin
            repeat ($urandom_range(4, 12)) @(posedge clk);
            set_bw(LOW_SOFT, BW_OFF, 0, 1);
            repeat ($urandom_range(4, 12)) @(posedge clk);
            set_bw(LOW_SOFT, BW_SOFT, 0, 1);
          end
        end
        wait_drained();
      join
    end
    u_mem.set_ready_rate(100);
    set_bw(LOW_SOFT, BW_OFF, 0, 0);
    set_bw(LOW_HARD, BW_OFF, 0, 0);
    errors += wr_order.require(
        '{
            "normal over low",
            "iso over low",
            "normal over iso low",
            "wb over unc",
            "unc over wb",
            "slot with low and normal lines over a low request",
            "low bit changed while waiting"
        }
    );
    $display("aw_budget: done at cycle %0d", cycle);
  endtask

  // An over-budget request waits past the age limit behind a held AW channel
  // with six normal write-backs ahead of it, enough to fill every place
  // between the arbiter and AW. Then fresh normal requests join it and the
  // channel is released. The old request must leave before the fresh ones.
  task automatic phase_aw_age();
    bit low_piece;
    int wait_low;
    order_settings(ORDER_AGE);
    order_low_parts();
    for (int round = 0; round < 16; round++) begin
      low_piece = (round % 2 == 0);
      aw_hold   = 1'b1;
      repeat (4) @(posedge clk);
      for (int i = 0; i < 6; i++) send_wb(pick_line(), '1, random_line(), 1'b0, 0);
      settle_wait();
      if (low_piece) send_unc_line(0, 1'b1, round % 4 == 0, LOW_SOFT + (round / 4) % 2);
      else send_wb(pick_line(), '1, random_line(), round % 4 == 1, LOW_SOFT + (round / 4) % 2);
      wait_low = ORDER_AGE + 2 * ORDER_LAG + 24;
      if (!low_piece) wait_low += int'(cfg.coalesce_wait) + SETTLE_EXTRA;
      repeat (wait_low) @(posedge clk);
      send_unc_line(1, 1'b1, 1'b0, $urandom_range(3));
      if (round % 4 >= 2) send_unc_line(0, 1'b1, 1'b0, $urandom_range(3));
      send_wb(pick_line(), '1, random_line(), 1'b0, $urandom_range(3));
      repeat (6) @(posedge clk);
      aw_hold = 1'b0;
      wait_drained();
    end
    set_bw(LOW_SOFT, BW_OFF, 0, 0);
    set_bw(LOW_HARD, BW_OFF, 0, 0);
    errors += wr_order.require('{"aged low over normal"});
    $display("aw_age: done at cycle %0d", cycle);
  endtask

  // Lines taken from each slice, and the cycle of the last one
  int unsigned wr_takes  [SERVED];
  longint      wr_take_at[SERVED];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < SERVED; s++) begin
        if (wr_valid[s] && wr_ready[s]) begin
          wr_takes[s]++;
          wr_take_at[s] = cycle;
        end
      end
    end
  end

  // Classes 0 to 3: normal, iso, low, iso low
  function automatic group_e class_group(int cls);
    return group_of(cls % 2 == 1, cls >= 2, 1'b0);
  endfunction

  // Coalescing arbiter. With AW held, ten lines of distinct blocks fill the
  // eight slots and the two AW queue entries. Then four lines of one class
  // are offered by each slice, two of which wait in its input queue for a
  // slot. When AW is released, slots free one at a time, and the cycle in
  // which a slice's third line is taken shows when its head entered a slot.
  // Heads must enter in group order. A round in which the input queues did
  // not hold exactly the two lines each is not judged.
  task automatic phase_slot_entry();
    localparam int unsigned ROUNDS = 24;
    int          cls         [SERVED];
    int          other;
    int          waiting;
    int unsigned base        [SERVED];
    longint      entered     [SERVED];
    bit          queues_full;
    int unsigned judged;
    int unsigned pairs       [string];
    group_e      group       [SERVED];
    string       names       [     4];
    names  = '{"normal", "iso", "low", "iso low"};
    judged = 0;
    order_settings(255);
    set_bw(LOW_SOFT, BW_SOFT, 0, 1);
    repeat (4) @(posedge clk);
    for (int round = 0; round < ROUNDS; round++) begin
      aw_hold = 1'b1;
      repeat (4) @(posedge clk);
      for (int i = 0; i < 10; i++) send_wb(pick_line_of(i % SERVED), '1, random_line(), 1'b0, 0);
      settle_wait();

      // Classes in a new order every round
      for (int s = 0; s < SERVED; s++) cls[s] = s;
      cls.shuffle();
      for (int s = 0; s < SERVED; s++) begin
        base[s]  = wr_takes[s];
        group[s] = class_group(cls[s]);
        for (int k = 0; k < 4; k++) begin
          send_wb(pick_line_of(s), '1, random_line(), cls[s] % 2 == 1,
                  (cls[s] >= 2) ? LOW_SOFT : 1);
        end
      end
      repeat (24) @(posedge clk);
      queues_full = 1'b1;
      for (int s = 0; s < SERVED; s++) begin
        if (wr_takes[s] - base[s] != 2 || !wr_valid[s]) queues_full = 1'b0;
      end

      aw_hold = 1'b0;
      for (int s = 0; s < SERVED; s++) entered[s] = -1;
      waiting = SERVED;
      for (int waited = 0; waited < 2000 && waiting != 0; waited++) begin
        @(posedge clk);
        for (int s = 0; s < SERVED; s++) begin
          if (entered[s] < 0 && wr_takes[s] - base[s] >= 3) begin
            entered[s] = wr_take_at[s];
            waiting--;
          end
        end
      end
      if (queues_full) begin
        judged++;
        for (int s = 0; s < SERVED; s++) begin
          for (other = 0; other < SERVED; other++) begin
            if (group[other] <= group[s]) continue;
            if (entered[other] < 0 || entered[s] < 0 || entered[other] > entered[s]) begin
              fail($sformatf(
                   "slot entry, round %0d: %s head of slice %0d entered a slot in cycle %0d, %s head of slice %0d in cycle %0d",
                   round,
                   names[cls[s]],
                   s,
                   entered[s],
                   names[cls[other]],
                   other,
                   entered[other]
                   ));
            end else if (entered[other] < entered[s]) begin
              string pair = $sformatf("%s over %s", names[cls[other]], names[cls[s]]);
              pairs[pair] = pairs.exists(pair) ? pairs[pair] + 1 : 1;
            end
          end
        end
      end
      wait_drained();
    end
    set_bw(LOW_SOFT, BW_OFF, 0, 0);
    $display("slot_entry: %0d of %0d rounds judged", judged, ROUNDS);
    foreach (pairs[pair]) $display("slot_entry: cover \"%s\" %0d", pair, pairs[pair]);
    if (judged < ROUNDS / 2) fail($sformatf("slot_entry: only %0d rounds judged", judged));
    foreach (names[i]) begin
      foreach (names[j]) begin
        string pair = $sformatf("%s over %s", names[i], names[j]);
        if (class_group(i) > class_group(j) && !pairs.exists(pair)) begin
          fail($sformatf("slot_entry: cover \"%s\" never hit", pair));
        end
      end
    end
    $display("slot_entry: done at cycle %0d", cycle);
  endtask

  // The read arbiter: the head read of every slice and read pieces of both
  // classes wait while AR is stalled, then go out at full or partial rate.
  // Later rounds let one over-budget read age behind the stall while fresh
  // normal reads join it.
  task automatic phase_ar_order();
    int aged_slice;
    order_settings(255);
    set_bw(LOW_SOFT, BW_SOFT, 0, 1);
    repeat (4) @(posedge clk);
    for (int round = 0; round < 24; round++) begin
      u_mem.set_ready_rate(0);
      repeat (4) @(posedge clk);
      for (int s = 0; s < SERVED; s++) begin
        send_fill(pick_line_of(s), one_in(3), pick_part(40));
        if (one_in(2)) send_fill(pick_line_of(s), one_in(3), pick_part(40));
      end
      for (int u = 0; u < UNC_STREAMS; u++) send_unc_line(u, 1'b0, one_in(3), pick_part(40));
      repeat (24) @(posedge clk);
      u_mem.set_ready_rate((round % 3 == 2) ? 30 : 100);
      wait_drained();
    end

    order_settings(ORDER_AGE);
    for (int round = 0; round < 16; round++) begin
      aged_slice = round % SERVED;
      u_mem.set_ready_rate(0);
      repeat (4) @(posedge clk);
      for (int i = 0; i < 4; i++) begin
        send_fill(pick_line_of((aged_slice + 1 + i % 2) % SERVED), 1'b0, 0);
      end
      repeat (16) @(posedge clk);
      if (round % 2 == 0) send_fill(pick_line_of(aged_slice), round % 4 == 0, LOW_SOFT);
      else send_unc_line(0, 1'b0, round % 4 == 1, LOW_SOFT);
      repeat (ORDER_AGE + 2 * ORDER_LAG + 24) @(posedge clk);
      send_fill(pick_line_of((aged_slice + 3) % SERVED), 1'b0, 1);
      send_unc_line(1, 1'b0, 1'b0, 2);
      repeat (6) @(posedge clk);
      u_mem.set_ready_rate(100);
      wait_drained();
    end
    set_bw(LOW_SOFT, BW_OFF, 0, 0);
    errors += rd_order.require(
        '{
            "iso over normal",
            "normal over low",
            "iso over low",
            "normal over iso low",
            "fill over unc",
            "unc over fill",
            "aged low over normal"
        }
    );
    $display("ar_order: done at cycle %0d", cycle);
  endtask

  // Random fills, write-backs and pieces of every class and partition, held
  // and then released. Pieces join before or after the lines settle. Two
  // partitions stay over budget, and the budgets of two more and the commit
  // flag change throughout.
  task automatic phase_order_mix(int rounds);
    la_t lines  [4];
    int  writes;
    int  reads;
    bit  early;
    bit  done;
    order_settings(one_in(2) ? 160 : 255);
    order_low_parts();
    set_bw(6, BW_SOFT, 300, 2);
    set_bw(7, BW_HARD, 600, 3);
    done = 1'b0;
    fork
      begin
        for (int round = 0; round < rounds; round++) begin
          while (wb_handle.size() > 2) @(posedge clk);
          case ($urandom_range(
              3
          ))
            0, 1: aw_hold = 1'b1;
            2: u_mem.set_ready_rate(0);
            default: u_mem.set_ready_rate($urandom_range(10, 50));
          endcase
          writes = $urandom_range(1, 6);
          while (writes > 0) begin
            if (writes >= 2 && one_in(3)) begin
              void'(pick_block(lines));
              for (int k = 0; k < 2 + $urandom_range(1); k++) begin
                send_wb(lines[k], random_mask(), random_line(), one_in(3), pick_part(40, 4));
              end
              writes -= 2;
            end else begin
              send_wb(pick_line(), random_mask(), random_line(), one_in(3), pick_part(40, 4));
              writes--;
            end
          end
          reads = $urandom_range(0, 6);
          for (int i = 0; i < reads; i++) send_fill(pick_line(), one_in(3), read_part());
          early = one_in(2);
          if (early) send_random_pieces();
          repeat (int'(cfg.coalesce_wait) + SETTLE_EXTRA + $urandom_range(40)) @(posedge clk);
          if (!early) begin
            send_random_pieces();
            repeat ($urandom_range(4, 20)) @(posedge clk);
          end
          aw_hold = 1'b0;
          u_mem.set_ready_rate($urandom_range(20, 100));
          if (one_in(3)) wait_drained();
          else repeat ($urandom_range(10, 60)) @(posedge clk);
        end
        done = 1'b1;
      end
      begin
        while (!done) begin
          int p = 6 + $urandom_range(1);
          case ($urandom_range(
              3
          ))
            0: set_bw(p, BW_OFF, 0, 1);
            1: set_bw(p, BW_SOFT, $urandom_range(400), $urandom_range(1, 4));
            2: set_bw(p, BW_HARD, $urandom_range(200, 400), $urandom_range(1, 4));
            default: commit_pending <= !commit_pending;
          endcase
          repeat ($urandom_range(30, 200)) @(posedge clk);
        end
      end
    join
    for (int p = 0; p < PARTS; p++) set_bw(p, BW_OFF, 0, 0);
    commit_pending <= 1'b0;
    u_mem.set_ready_rate(100);
    wait_drained();
    errors += wr_order.require(
        '{
            "iso over normal",
            "normal over low",
            "iso over low",
            "normal over iso low",
            "wb over unc",
            "unc over wb",
            "slot with iso and normal lines over a lower request",
            "slot with low and normal lines over a low request"
        }
    );
    errors += rd_order.require(
        '{
            "iso over normal",
            "normal over low",
            "iso over low",
            "normal over iso low",
            "fill over unc",
            "unc over fill"
        }
    );
    $display("order_mix: done at cycle %0d", cycle);
  endtask
