// ============================================================================
// hly_tb_cover.sv : cover points of the top-level test plan
// ============================================================================

`timescale 1ns / 1ps

// The points watch hly_tb.u_dut through hierarchical names, so the design
// carries none of them. Stash points read the records that the stash source
// sends to the crossbar, which needs no names inside the stash units.
module hly_tb_cover
  import hly_pkg::*;
  import hly_regs_pkg::*;
#(
    parameter int unsigned SLICES = 8
);

  localparam int unsigned REC_WORD1 = 32;
  localparam int unsigned MAX_BURST_LINES = 64;
  localparam int unsigned REASONS = 11;
  localparam int unsigned DROP_RING_FULL = 10;

  logic clk;
  logic rst_n;
  assign clk   = hly_tb.u_dut.i_clk;
  assign rst_n = hly_tb.u_dut.i_rst_n;

  // ==========================================================================
  // Stash records at the crossbar
  // ==========================================================================

  hly_ring_cfg_t [      RINGS-1:0]      ring_cfg;
  logic          [STASH_PORTS-1:0]      rec_seen;
  logic          [STASH_PORTS-1:0][2:0] rec_class;
  logic          [STASH_PORTS-1:0][7:0] rec_reason;
  logic          [STASH_PORTS-1:0][2:0] rec_ring;

  assign ring_cfg = hly_tb.u_dut.u_regs.o_ring;

  // Each port's records, from its own source into its own record ring
  for (genvar p = 0; p < STASH_PORTS; p++) begin : g_port
    hly_req_t     stash_req;
    hly_rec_cfg_t rec_cfg;
    la_t          rec_first;
    la_t          rec_end;
    logic         stash_taken;

    assign stash_req = hly_tb.u_dut.src_req[SRC_STASH+p];
    assign rec_cfg = hly_tb.u_dut.u_regs.o_rec[p];
    assign rec_first = la_t'({rec_cfg.base, {LINES_MB_W{1'b0}}});
    assign rec_end = rec_first + la_t'(ring_entries(rec_cfg.size));
    assign stash_taken = hly_tb.u_dut.src_req_valid[SRC_STASH+p] &&
        hly_tb.u_dut.src_req_ready[SRC_STASH+p];
    assign rec_seen[p] = rst_n && stash_taken && stash_req.op == OP_WRITE && rec_cfg.en &&
        stash_req.la >= rec_first && stash_req.la < rec_end;
    assign rec_class[p] = stash_req.data[REC_WORD1+4+:3];
    assign rec_reason[p] = stash_req.data[REC_WORD1+8+:8];
    assign rec_ring[p] = stash_req.data[REC_WORD1+16+:3];
  end

  // Records by class and drop reason (bit fields of word 1)
  logic [CLASSES-1:0] class_seen;
  logic [REASONS-1:0] reason_seen;
  logic               ring_drop_full;

  always_comb begin
    class_seen     = '0;
    reason_seen    = '0;
    ring_drop_full = 1'b0;
    for (int p = 0; p < STASH_PORTS; p++) begin
      if (rec_seen[p]) begin
        if (32'(rec_class[p]) < CLASSES) class_seen[rec_class[p]] = 1'b1;
        if (32'(rec_reason[p]) < REASONS) reason_seen[rec_reason[p]] = 1'b1;

        // Policy 3 acts as drop-newest
        if (rec_reason[p] == 8'(DROP_RING_FULL) && ring_cfg[rec_ring[p]].policy[1]) begin
          ring_drop_full = 1'b1;
        end
      end
    end
  end

  c_class_good :
  cover property (@(posedge clk) class_seen[0]);
  c_class_gap :
  cover property (@(posedge clk) class_seen[1]);
  c_class_late :
  cover property (@(posedge clk) class_seen[2]);
  c_class_duplicate :
  cover property (@(posedge clk) class_seen[3]);
  c_class_corrupt :
  cover property (@(posedge clk) class_seen[4]);

  c_drop_none :
  cover property (@(posedge clk) reason_seen[0]);
  c_drop_header :
  cover property (@(posedge clk) reason_seen[1]);
  c_drop_partial :
  cover property (@(posedge clk) reason_seen[2]);
  c_drop_truncated :
  cover property (@(posedge clk) reason_seen[3]);
  c_drop_overlong :
  cover property (@(posedge clk) reason_seen[4]);
  c_drop_crc :
  cover property (@(posedge clk) reason_seen[5]);
  c_drop_late :
  cover property (@(posedge clk) reason_seen[6]);
  c_drop_duplicate :
  cover property (@(posedge clk) reason_seen[7]);
  c_drop_no_ring :
  cover property (@(posedge clk) reason_seen[8]);
  c_drop_no_window :
  cover property (@(posedge clk) reason_seen[9]);
  c_drop_ring_full :
  cover property (@(posedge clk) reason_seen[10]);

  // ==========================================================================
  // Ring shortfall under each policy
  // ==========================================================================

  logic [RINGS-1:0] ring_short;
  logic [RINGS-1:0] ring_overwrite;
  logic             port_stalled;

  assign port_stalled = |(hly_tb.u_dut.i_stash_tvalid & ~hly_tb.u_dut.o_stash_tready);

  for (genvar r = 0; r < RINGS; r++) begin : g_ring
    logic [PTR_OFF_W-1:0] entries;
    logic [  PTR_OFF_W:0] fill;

    assign entries = ring_entries(ring_cfg[r].size);
    assign fill = ring_distance(ring_cfg[r].cons, hly_tb.u_dut.u_regs.i_ring_prod[r], entries);
    assign ring_short[r] = ring_cfg[r].en && ring_cfg[r].policy == POLICY_BACKPRESSURE &&
        ({1'b0, entries} - fill) < (PTR_OFF_W + 1)'(MAX_BURST_LINES);
    assign ring_overwrite[r] = hly_tb.u_dut.u_regs.i_ring_cons_set[r] && ring_cfg[r].policy == POLICY_OVERWRITE;
  end

  // Backpressure: the port stalls while a ring has less room than a burst
  c_ring_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) port_stalled && |ring_short);
  c_ring_overwrite :
  cover property (@(posedge clk) disable iff (!rst_n) |ring_overwrite);
  c_ring_drop_newest :
  cover property (@(posedge clk) disable iff (!rst_n) ring_drop_full);

  // ==========================================================================
  // Maintenance operations
  // ==========================================================================

  hly_maint_cmd_t maint_cmd;
  logic           maint_taken;

  assign maint_cmd   = hly_tb.u_dut.u_regs.o_maint;
  assign maint_taken = maint_cmd.start && !hly_tb.u_dut.u_maint.o_busy;

  // Clean, invalidate and clean-invalidate over a range, a partition and all
  c_maint_clean_range :
  cover property (@(posedge clk) disable iff (!rst_n)
      maint_taken && maint_cmd.op == MAINT_OP_CLEAN && maint_cmd.scope == MAINT_SCOPE_RANGE);
  c_maint_clean_part :
  cover property (@(posedge clk) disable iff (!rst_n)
      maint_taken && maint_cmd.op == MAINT_OP_CLEAN && maint_cmd.scope == MAINT_SCOPE_PART);
  c_maint_clean_all :
  cover property (@(posedge clk) disable iff (!rst_n)
      maint_taken && maint_cmd.op == MAINT_OP_CLEAN && maint_cmd.scope == MAINT_SCOPE_ALL);
  c_maint_inval_range :
  cover property (@(posedge clk) disable iff (!rst_n)
      maint_taken && maint_cmd.op == MAINT_OP_INVAL && maint_cmd.scope == MAINT_SCOPE_RANGE);
  c_maint_inval_part :
  cover property (@(posedge clk) disable iff (!rst_n)
      maint_taken && maint_cmd.op == MAINT_OP_INVAL && maint_cmd.scope == MAINT_SCOPE_PART);
  c_maint_inval_all :
  cover property (@(posedge clk) disable iff (!rst_n)
      maint_taken && maint_cmd.op == MAINT_OP_INVAL && maint_cmd.scope == MAINT_SCOPE_ALL);
  c_maint_clean_inv_range :
  cover property (@(posedge clk) disable iff (!rst_n)
      maint_taken && maint_cmd.op == MAINT_OP_CLEAN_INV && maint_cmd.scope == MAINT_SCOPE_RANGE);
  c_maint_clean_inv_part :
  cover property (@(posedge clk) disable iff (!rst_n)
      maint_taken && maint_cmd.op == MAINT_OP_CLEAN_INV && maint_cmd.scope == MAINT_SCOPE_PART);
  c_maint_clean_inv_all :
  cover property (@(posedge clk) disable iff (!rst_n)
      maint_taken && maint_cmd.op == MAINT_OP_CLEAN_INV && maint_cmd.scope == MAINT_SCOPE_ALL);

  c_maint_noop :
  cover property (@(posedge clk) disable iff (!rst_n)
      maint_taken && (maint_cmd.op == MAINT_OP_NONE || maint_cmd.scope == MAINT_SCOPE_RSVD));
  c_maint_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      maint_taken && maint_cmd.op != MAINT_OP_NONE && maint_cmd.scope == MAINT_SCOPE_RANGE &&
      maint_cmd.first > maint_cmd.last);
  c_commit_clean :
  cover property (@(posedge clk) disable iff (!rst_n)
      hly_tb.u_dut.cc_valid && hly_tb.u_dut.cc_ready);

  // ==========================================================================
  // Commit, memory errors and reorder buffer
  // ==========================================================================

  logic [SLICES-1:0] fill_err;
  logic [SLICES-1:0] wb_err;
  logic [ HOSTS-1:0] rob_txn_full;
  logic [ HOSTS-1:0] rob_slot_full;

  // A commit held by a transaction in a changed window
  c_commit_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
      hly_tb.u_dut.commit_pending && |(hly_tb.u_dut.win_busy & hly_tb.u_dut.win_changed));

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    assign fill_err[s] = hly_tb.u_dut.fill_valid[s] && hly_tb.u_dut.fill[s].err;
    assign wb_err[s]   = hly_tb.u_dut.wr_ack_valid[s] && hly_tb.u_dut.wr_ack[s].err;
  end

  c_mem_err_fill :
  cover property (@(posedge clk) disable iff (!rst_n) |fill_err);
  c_mem_err_write_back :
  cover property (@(posedge clk) disable iff (!rst_n) |wb_err);

  assign rob_txn_full[0]  = !hly_tb.u_dut.g_host[0].u_host_port.rtxn_ok;
  assign rob_txn_full[1]  = !hly_tb.u_dut.g_host[1].u_host_port.rtxn_ok;
  assign rob_txn_full[2]  = !hly_tb.u_dut.g_host[2].u_host_port.rtxn_ok;
  assign rob_txn_full[3]  = !hly_tb.u_dut.g_host[3].u_host_port.rtxn_ok;
  assign rob_slot_full[0] = !hly_tb.u_dut.g_host[0].u_host_port.slot_ok;
  assign rob_slot_full[1] = !hly_tb.u_dut.g_host[1].u_host_port.slot_ok;
  assign rob_slot_full[2] = !hly_tb.u_dut.g_host[2].u_host_port.slot_ok;
  assign rob_slot_full[3] = !hly_tb.u_dut.g_host[3].u_host_port.slot_ok;

  // Every read entry open, and every line slot taken
  c_rob_txn_full :
  cover property (@(posedge clk) disable iff (!rst_n) |rob_txn_full);
  c_rob_slot_full :
  cover property (@(posedge clk) disable iff (!rst_n) |rob_slot_full);

endmodule
