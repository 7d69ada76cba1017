// ============================================================================
// hly_slice_window.sv : issue window of one request class
// ============================================================================

module hly_slice_window
  import hly_pkg::*;
  import hly_slice_pipe_pkg::*;
#(
    parameter int unsigned SLICES     = 8,
    parameter int unsigned SETS       = 512,
    parameter int unsigned WAIT_LIMIT = STASH_WAIT
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  age_t        i_age_limit,
    input  logic        i_push_valid,
    input  hly_req_t    i_push_req,
    output logic        o_push_ready,
    output window_vec_t o_valid,
    output window_cmd_t o_cmd       [WINDOW_ENTRIES],
    output window_vec_t o_aged,
    output window_vec_t o_waited,
    output window_vec_t o_same_set,
    input  window_vec_t i_pick,
    output payload_t    o_payload,
    input  window_vec_t i_take
);

  localparam int unsigned SB = $clog2(SLICES);
  localparam int unsigned XB = $clog2(SETS);
  localparam age_t WAIT_AGE = age_t'(WAIT_LIMIT);

  window_vec_t  valid_r;
  window_vec_t  valid_nxt;
  window_cmd_t  cmd_r      [WINDOW_ENTRIES];
  window_cmd_t  cmd_nxt    [WINDOW_ENTRIES];
  age_t         age_r      [WINDOW_ENTRIES];
  age_t         age_nxt    [WINDOW_ENTRIES];
  window_vec_t  aged_r;
  window_vec_t  aged_nxt;
  window_vec_t  waited_r;
  window_vec_t  waited_nxt;
  window_slot_t slot_r     [WINDOW_ENTRIES];
  window_slot_t slot_nxt   [WINDOW_ENTRIES];
  mask_t        slot_mask_r[WINDOW_ENTRIES];
  line_t        slot_data_r[WINDOW_ENTRIES];

  window_cmd_t  push_cmd;
  logic         empty;
  logic         push;
  logic         store;
  window_vec_t  shift;
  window_vec_t  kept;
  window_vec_t  put;
  window_vec_t  used;
  window_slot_t free_slot;
  window_slot_t pick_slot;

  function automatic age_t age_step(age_t age);
    return (age == '1) ? age : age + age_t'(1);
  endfunction

  // ==========================================================================
  // Entries offered to issue
  // ==========================================================================

  assign push_cmd = '{
          la: i_push_req.la,
          hdr: '{
              src: i_push_req.src,
              tag: i_push_req.tag,
              op: i_push_req.op,
              part: i_push_req.part,
              nt: i_push_req.nt,
              iso: i_push_req.iso,
              full: (i_push_req.mask == '1)
          }
      };

  assign empty = !valid_r[0];

  // An arriving request is offered in its own cycle while the window is empty
  always_comb begin
    o_valid  = valid_r;
    o_aged   = aged_r;
    o_waited = waited_r;
    for (int unsigned entry = 0; entry < WINDOW_ENTRIES; entry++) begin
      o_cmd[entry] = cmd_r[entry];
    end
    if (empty) begin
      o_valid[0]  = i_push_valid;
      o_cmd[0]    = push_cmd;
      o_aged[0]   = (i_age_limit == '0);
      o_waited[0] = (WAIT_LIMIT == 0);
    end
  end

  // Older entry of the same set
  always_comb begin
    o_same_set = '0;
    for (int unsigned entry = 1; entry < WINDOW_ENTRIES; entry++) begin
      for (int unsigned older = 0; older < entry; older++) begin
        if (o_valid[older] && o_cmd[older].la[SB+XB-1:SB] == o_cmd[entry].la[SB+XB-1:SB]) begin
          o_same_set[entry] = 1'b1;
        end
      end
    end
  end

  // Payload of the picked entry
  always_comb begin
    pick_slot = '0;
    for (int unsigned entry = 0; entry < WINDOW_ENTRIES; entry++) begin
      if (i_pick[entry]) begin
        pick_slot |= slot_r[entry];
      end
    end
    if (empty) begin
      o_payload = '{mask: i_push_req.mask, data: i_push_req.data};
    end else begin
      o_payload = '{mask: slot_mask_r[pick_slot], data: slot_data_r[pick_slot]};
    end
  end

  // ==========================================================================
  // Push and collapse
  // ==========================================================================

  assign o_push_ready = !valid_r[WINDOW_ENTRIES-1];
  assign push         = i_push_valid && o_push_ready;

  // A request taken in its own cycle is not stored
  assign store        = push && !(empty && i_take[0]);

  always_comb begin
    used = '0;
    for (int unsigned entry = 0; entry < WINDOW_ENTRIES; entry++) begin
      if (valid_r[entry]) begin
        used[slot_r[entry]] = 1'b1;
      end
    end
    free_slot = '0;
    for (int slot = WINDOW_ENTRIES - 1; slot >= 0; slot--) begin
      if (!used[slot]) begin
        free_slot = window_slot_t'(slot);
      end
    end
  end

  // The taken entry and every entry above it move down one place
  assign shift = (i_take != '0) ? ~(i_take - window_vec_t'(1)) : '0;

  always_comb begin
    window_slot_t above;
    for (int unsigned entry = 0; entry < WINDOW_ENTRIES; entry++) begin
      above = window_slot_t'((entry + 1 < WINDOW_ENTRIES) ? entry + 1 : entry);
      if (!shift[entry]) begin
        kept[entry]     = valid_r[entry];
        cmd_nxt[entry]  = cmd_r[entry];
        age_nxt[entry]  = age_step(age_r[entry]);
        slot_nxt[entry] = slot_r[entry];
      end else begin
        kept[entry]     = (entry + 1 < WINDOW_ENTRIES) && valid_r[above];
        cmd_nxt[entry]  = cmd_r[above];
        age_nxt[entry]  = age_step(age_r[above]);
        slot_nxt[entry] = slot_r[above];
      end
    end

    // New entry in the first free place
    for (int unsigned entry = 0; entry < WINDOW_ENTRIES; entry++) begin
      put[entry] = store && !kept[entry] && (entry == 0 || kept[entry-1]);
      if (put[entry]) begin
        cmd_nxt[entry]  = push_cmd;
        age_nxt[entry]  = age_t'(1);
        slot_nxt[entry] = free_slot;
      end
      aged_nxt[entry]   = (age_nxt[entry] >= i_age_limit);
      waited_nxt[entry] = (age_nxt[entry] >= WAIT_AGE);
    end
    valid_nxt = kept | put;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      aged_r   <= '0;
      waited_r <= '0;
      for (int unsigned entry = 0; entry < WINDOW_ENTRIES; entry++) begin
        age_r[entry]  <= '0;
        slot_r[entry] <= '0;
      end
    end else begin
      valid_r  <= valid_nxt;
      aged_r   <= aged_nxt;
      waited_r <= waited_nxt;
      for (int unsigned entry = 0; entry < WINDOW_ENTRIES; entry++) begin
        age_r[entry]  <= age_nxt[entry];
        slot_r[entry] <= slot_nxt[entry];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned entry = 0; entry < WINDOW_ENTRIES; entry++) begin
      cmd_r[entry] <= cmd_nxt[entry];
    end
  end

  // ==========================================================================
  // Slot store
  // ==========================================================================

  // Slots never move. An entry takes the lowest free slot when it is stored
  // and leaves it when it issues.
  always_ff @(posedge i_clk) begin
    if (store) begin
      slot_mask_r[free_slot] <= i_push_req.mask;
      slot_data_r[free_slot] <= i_push_req.data;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (WINDOW_ENTRIES == 2 ** WINDOW_SLOT_W)
    else $fatal(1, "hly_slice_window: WINDOW_ENTRIES must be 2 ** WINDOW_SLOT_W");
    assert (WAIT_LIMIT < 2 ** AGE_W)
    else $fatal(1, "hly_slice_window: WAIT_LIMIT must fit an age");
  end

  // Valid entries from place 0 up
  a_entries_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (valid_r & (valid_r + window_vec_t'(1))) == '0);

  // Ages fall from place 0 up, so the waited entries are the oldest ones
  a_waited_oldest_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((o_waited & o_valid) & ((o_waited & o_valid) + window_vec_t'(1))) == '0);

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0(i_take) && (i_take & ~o_valid) == '0);

  a_pick_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0(i_pick) && (i_pick & ~o_valid) == '0);

  a_take_is_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take != '0 |-> i_take == i_pick);

  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store |-> !used[free_slot]);

  // Slots of the valid entries differ
  logic slots_distinct;

  always_comb begin
    slots_distinct = 1'b1;
    for (int unsigned entry = 0; entry < WINDOW_ENTRIES; entry++) begin
      for (int unsigned other = 0; other < entry; other++) begin
        if (valid_r[entry] && valid_r[other] && slot_r[entry] == slot_r[other]) begin
          slots_distinct = 1'b0;
        end
      end
    end
  end

  a_slots_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slots_distinct);

  // Payloads kept in entry order beside the window, moved as the entries move,
  // so that a taken entry's payload is checked against the one it came with
  payload_t shadow_r[WINDOW_ENTRIES];
  payload_t shadow_nxt[WINDOW_ENTRIES];
  payload_t taken_payload;

  always_comb begin
    window_slot_t above;
    taken_payload = '{mask: i_push_req.mask, data: i_push_req.data};
    for (int unsigned entry = 0; entry < WINDOW_ENTRIES; entry++) begin
      if (i_take[entry] && !empty) begin
        taken_payload = shadow_r[entry];
      end
    end
    for (int unsigned entry = 0; entry < WINDOW_ENTRIES; entry++) begin
      above = window_slot_t'((entry + 1 < WINDOW_ENTRIES) ? entry + 1 : entry);
      shadow_nxt[entry] = shift[entry] ? shadow_r[above] : shadow_r[entry];
      if (put[entry]) begin
        shadow_nxt[entry] = '{mask: i_push_req.mask, data: i_push_req.data};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned entry = 0; entry < WINDOW_ENTRIES; entry++) begin
      shadow_r[entry] <= shadow_nxt[entry];
    end
  end

  // Case equality, because reads and unwritten bytes carry unknown data
  a_payload_of_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take != '0 |-> o_payload === taken_payload);
`endif

endmodule
