// L1 miss table and same-line waiters
// Each entry holds one read miss, atomic or fence from allocation until its
// response reaches the CU, and its index is the flit id. A read entry takes
// later loads of its line as waiters until something marks it no-install.
// Entries that must wait for a drain or a sync slot sit in the WAIT state
// and are handed to the bank queues one per cycle. An ordered system-scope
// atomic goes back to WAIT to fence every bank, before it is sent when it
// releases and after its response when it acquires.
module rz_l1_miss
  import rz_pkg::*;
  import rz_l1_pkg::*;
#(
    parameter int unsigned NumBanks = 8,
    parameter int unsigned SyncSlots = 4,
    localparam int unsigned BankW = (NumBanks > 1) ? $clog2(NumBanks) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,

    // Lookup of the line in the tag stage, kept in a copy of the stage-1
    // line register loaded from the next line
    input  line_t                 s1_next_line_i,
    output logic                  s1_joinable_o,
    output logic [MissIdxW-1:0]   s1_joinable_idx_o,
    input  logic                  mark_line_i,
    input  logic                  flash_i,

    // Allocation in the tag stage
    output logic [MissCountW-1:0] free_count_o,
    output logic [MissIdxW-1:0]   alloc_idx_o,
    input  logic                  alloc_i,
    input  miss_entry_t           alloc_entry_i,
    input  logic                  alloc_out_i,
    input  logic                  alloc_no_install_i,
    input  logic                  alloc_slot_i,
    output logic                  slot_free_o,

    // Waiters
    output logic                  waiter_free_o,
    input  logic                  join_i,
    input  logic [MissIdxW-1:0]   join_idx_i,
    input  logic [TagW-1:0]       join_tag_i,
    input  logic [MissIdxW-1:0]   replay_idx_i,
    output logic                  replay_found_o,
    output logic [TagW-1:0]       replay_tag_o,
    input  logic                  replay_take_i,

    // Waiting entries ready to queue
    output logic                  pick_valid_o,
    output logic [MissIdxW-1:0]   pick_idx_o,
    output miss_kind_e            pick_kind_o,
    output logic                  pick_banks_o,
    output line_t                 pick_line_o,
    input  logic                  pick_take_i,
    input  logic                  pick_done_i,

    // Reserved-lane hazards of a new entry and of the pick
    input  logic                  alloc_hazard_i,
    input  logic [WcbIdxW-1:0]    alloc_hazard_wcb_i,
    input  logic                  pick_hazard_i,
    input  logic [WcbIdxW-1:0]    pick_hazard_wcb_i,
    input  logic                  hazard_clear_i,
    input  logic [WcbIdxW-1:0]    hazard_clear_wcb_i,

    // Network events
    input  logic                  sent_i,
    input  logic [MissIdxW-1:0]   sent_idx_i,
    input  logic                  fill_i,
    input  logic [MissIdxW-1:0]   fill_idx_i,
    input  logic [WordW-1:0]      fill_word_i,
    input  logic                  fill_err_i,
    input  logic                  fence_rsp_i,
    input  logic [MissIdxW-1:0]   fence_idx_i,
    input  logic [BankW-1:0]      fence_bank_i,
    input  logic                  fence_err_i,

    // Retire after the response, or after the fill and its waiters
    input  logic                  retire_i,
    input  logic [MissIdxW-1:0]   retire_idx_i,
    input  logic                  fill_done_i,
    input  logic [MissIdxW-1:0]   fill_done_idx_i,
    output logic                  done_valid_o,
    output logic [MissIdxW-1:0]   done_idx_o,

    // Drain engine
    output logic                  drain_request_o,
    input  logic                  drain_snapshot_i,
    input  logic                  drain_finish_i,

    // Normal-lane checks of both WCB pick candidates
    input  line_t                 side_all_line_i,
    input  line_t                 side_rest_line_i,
    input  logic                  side_rest_i,
    output logic                  side_normal_hit_o,
    output logic [NumBanks-1:0]   bank_busy_o,

    // Entry view
    output miss_entry_t           entry_o      [MissEntries],
    output logic [MissEntries-1:0] no_install_o,
    output logic [MissEntries-1:0] hazard_o,
    output logic [MissEntries-1:0] sent_o,
    output logic [MissEntries-1:0] out_o,
    output logic [MissEntries-1:0] bank_fence_o,
    output logic [MissEntries-1:0] err_o
);

  miss_state_e          state_q       [MissEntries];
  miss_entry_t          entry_q       [MissEntries];
  logic [MissEntries-1:0] no_install_q;
  logic [MissEntries-1:0] covered_q;
  logic [MissEntries-1:0] slot_held_q;
  logic [MissEntries-1:0] sent_q;
  logic [MissEntries-1:0] err_q;
  logic [MissEntries-1:0] answered_q;
  logic [MissEntries-1:0] hazard_q;
  logic [WcbIdxW-1:0]   hazard_wcb_q  [MissEntries];
  logic [NumBanks-1:0]  bank_wait_q   [MissEntries];
  logic [2:0]           slots_used_q;

  logic [WaiterEntries-1:0] waiter_valid_q;
  logic [MissIdxW-1:0]  waiter_entry_q [WaiterEntries];
  logic [TagW-1:0]      waiter_tag_q   [WaiterEntries];

  function automatic logic [BankW-1:0] entry_bank_of(logic [BankW-1:0] low_bits);
    return (NumBanks > 1) ? low_bits : '0;
  endfunction

  // Entry vectors
  logic [MissEntries-1:0] free_vec;
  logic [MissEntries-1:0] read_vec;
  logic [MissEntries-1:0] s1_line_vec;
  logic [MissEntries-1:0] joinable_vec;
  logic [MissEntries-1:0] pick_vec;
  logic [MissEntries-1:0] done_vec;
  logic [MissEntries-1:0] drain_wait_vec;
  logic [MissEntries-1:0] side_normal_all_vec;
  logic [MissEntries-1:0] side_normal_rest_vec;
  logic [MissEntries-1:0] bank_fence_vec;

  assign slot_free_o = (32'(slots_used_q) < SyncSlots);

  line_t s1_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s1_line_q <= '0;
    else s1_line_q <= s1_next_line_i;
  end

  always_comb begin
    for (int unsigned i = 0; i < MissEntries; i++) begin
      free_vec[i] = (state_q[i] == MISS_FREE);
      read_vec[i] = !free_vec[i] && (entry_q[i].kind == MISS_READ);
      bank_fence_vec[i] = ((entry_q[i].kind == MISS_FENCE) && entry_q[i].bank_part) ||
          ((entry_q[i].kind == MISS_ATOMIC) && (entry_q[i].release_fence || answered_q[i]));
      s1_line_vec[i] = read_vec[i] && (entry_q[i].addr[AddrW-1:OffsetW] == s1_line_q);
      joinable_vec[i] = s1_line_vec[i] && !no_install_q[i];
      pick_vec[i] = (state_q[i] == MISS_WAIT) && !entry_q[i].wait_drain &&
          (!entry_q[i].needs_slot || slot_held_q[i] || slot_free_o);
      done_vec[i] = (state_q[i] == MISS_DONE);
      drain_wait_vec[i] = (state_q[i] == MISS_WAIT) && entry_q[i].wait_drain && !covered_q[i];
      side_normal_all_vec[i] = (state_q[i] == MISS_OUT) && (entry_q[i].kind != MISS_FENCE) &&
          !bank_fence_vec[i] && (entry_q[i].addr[AddrW-1:OffsetW] == side_all_line_i);
      side_normal_rest_vec[i] = (state_q[i] == MISS_OUT) && (entry_q[i].kind != MISS_FENCE) &&
          !bank_fence_vec[i] && (entry_q[i].addr[AddrW-1:OffsetW] == side_rest_line_i);
    end
  end

  function automatic logic [MissIdxW-1:0] first_index(logic [MissEntries-1:0] vec);
    return MissIdxW'(lowest_set(32'(vec)));
  endfunction

  // Free entries, counted in a register because the CU admission check in
  // front of the tag port reads it. An entry leaves FREE only by alloc_i and
  // returns only by retire_i or fill_done_i, each on a distinct entry.
  logic [MissCountW-1:0] free_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q <= MissCountW'(MissEntries);
    end else begin
      free_count_q <= free_count_q - MissCountW'(alloc_i) + MissCountW'(retire_i) +
          MissCountW'(fill_done_i);
    end
  end

  assign free_count_o = free_count_q;

  assign alloc_idx_o = first_index(free_vec);
  assign s1_joinable_o = (joinable_vec != '0);
  assign s1_joinable_idx_o = first_index(joinable_vec);
  assign done_valid_o = (done_vec != '0);
  assign done_idx_o = first_index(done_vec);
  assign drain_request_o = (drain_wait_vec != '0);

  // Both WCB candidates are compared, and the WCB's registered close picks
  // the result, so that its select does not sit in front of 32 compares.
  assign side_normal_hit_o = side_rest_i ? (side_normal_rest_vec != '0) : (side_normal_all_vec != '0);

  // Pick of a waiting entry
  // The pick is registered, so it is worked out a cycle ahead, once over
  // every waiting entry and once without the entry in the pick, for a cycle
  // in which that entry is taken. Whether it is taken is known late in
  // stage 1, so both are registered and the registered take picks between
  // them in the next cycle. An entry stays waiting until it is taken, so
  // the pick only has to look at the sync slots again.
  typedef struct packed {
    logic                valid;
    logic [MissIdxW-1:0] idx;
    miss_kind_e          kind;
    logic                banks;
    line_t               line;
    logic                slot;
  } pick_t;

  pick_t                  pick_all_q;
  pick_t                  pick_rest_q;
  logic                   pick_taken_q;
  pick_t                  pick;
  logic                   pick_rest_valid;
  logic [MissEntries-1:0] rest_of_all_vec;
  logic [MissEntries-1:0] rest_of_rest_vec;
  logic [MissIdxW-1:0]    pick_all_idx;
  logic [MissIdxW-1:0]    pick_rest_idx;

  assign pick = pick_taken_q ? pick_rest_q : pick_all_q;

  // The entries other than the pick are found for both registered
  // candidates, and the registered take selects between them after the
  // priority encoders, so it does not sit in front of them.
  always_comb begin
    for (int unsigned i = 0; i < MissEntries; i++) begin
      rest_of_all_vec[i] = pick_vec[i] && !(pick_all_q.valid && (pick_all_q.idx == MissIdxW'(i)));
      rest_of_rest_vec[i] = pick_vec[i] && !(pick_rest_q.valid && (pick_rest_q.idx == MissIdxW'(i)));
    end
  end

  assign pick_rest_valid = pick_taken_q ? (rest_of_rest_vec != '0) : (rest_of_all_vec != '0);
  assign pick_all_idx = first_index(pick_vec);
  assign pick_rest_idx = pick_taken_q ? first_index(rest_of_rest_vec) : first_index(rest_of_all_vec);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_all_q   <= '0;
      pick_rest_q  <= '0;
      pick_taken_q <= 1'b0;
    end else begin
      pick_all_q.valid  <= (pick_vec != '0);
      pick_all_q.idx    <= pick_all_idx;
      pick_all_q.kind   <= entry_q[pick_all_idx].kind;
      pick_all_q.banks  <= bank_fence_vec[pick_all_idx];
      pick_all_q.line   <= entry_q[pick_all_idx].addr[AddrW-1:OffsetW];
      pick_all_q.slot   <= entry_q[pick_all_idx].needs_slot && !slot_held_q[pick_all_idx];
      pick_rest_q.valid <= pick_rest_valid;
      pick_rest_q.idx   <= pick_rest_idx;
      pick_rest_q.kind  <= entry_q[pick_rest_idx].kind;
      pick_rest_q.banks <= bank_fence_vec[pick_rest_idx];
      pick_rest_q.line  <= entry_q[pick_rest_idx].addr[AddrW-1:OffsetW];
      pick_rest_q.slot  <= entry_q[pick_rest_idx].needs_slot && !slot_held_q[pick_rest_idx];
      pick_taken_q      <= pick_take_i;
    end
  end

  // A pick that needs a sync slot waits while none is free
  assign pick_valid_o = pick.valid && (!pick.slot || slot_free_o);
  assign pick_idx_o = pick.idx;
  assign pick_kind_o = pick.kind;
  assign pick_banks_o = pick.banks;
  assign pick_line_o = pick.line;

  // Busy banks on the normal lane
  always_comb begin
    bank_busy_o = '0;
    for (int unsigned i = 0; i < MissEntries; i++) begin
      if (state_q[i] == MISS_OUT) begin
        if (bank_fence_vec[i]) bank_busy_o = bank_busy_o | bank_wait_q[i];
        else bank_busy_o[entry_bank_of(entry_q[i].addr[OffsetW+:BankW])] = 1'b1;
      end
    end
  end

  // Slot accounting
  logic slot_take;
  logic slot_give;

  assign slot_take = (alloc_i && alloc_slot_i) || (pick_take_i && pick.slot);
  assign slot_give = retire_i && slot_held_q[retire_idx_i];

  // Entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < MissEntries; i++) begin
        state_q[i]      <= MISS_FREE;
        entry_q[i]      <= '0;
        hazard_wcb_q[i] <= '0;
        bank_wait_q[i]  <= '0;
      end
      no_install_q <= '0;
      covered_q    <= '0;
      slot_held_q  <= '0;
      sent_q       <= '0;
      err_q        <= '0;
      answered_q   <= '0;
      hazard_q     <= '0;
      slots_used_q <= '0;
    end else begin
      if (flash_i) no_install_q <= no_install_q | read_vec;
      if (mark_line_i) no_install_q <= no_install_q | s1_line_vec | (flash_i ? read_vec : '0);

      for (int unsigned i = 0; i < MissEntries; i++) begin
        if (hazard_clear_i && hazard_q[i] && (hazard_wcb_q[i] == hazard_clear_wcb_i)) begin
          hazard_q[i] <= 1'b0;
        end
      end

      if (drain_snapshot_i) covered_q <= covered_q | drain_wait_vec;
      if (drain_finish_i) begin
        for (int unsigned i = 0; i < MissEntries; i++) begin
          if (covered_q[i]) entry_q[i].wait_drain <= 1'b0;
        end
        covered_q <= '0;
      end

      if (slot_take && !slot_give) slots_used_q <= slots_used_q + 1'b1;
      else if (slot_give && !slot_take) slots_used_q <= slots_used_q - 1'b1;

      if (pick_take_i) begin
        state_q[pick_idx_o] <= pick_done_i ? MISS_DONE : MISS_OUT;
        slot_held_q[pick_idx_o] <= entry_q[pick_idx_o].needs_slot;
      end

      // A waiting entry's bank-wait bits and hazard are never read, so the
      // pick's are written in every cycle and not only when it is taken,
      // which stage 1 decides late.
      if (pick.valid) begin
        bank_wait_q[pick_idx_o] <= bank_fence_vec[pick_idx_o] ? '1 : '0;
        hazard_q[pick_idx_o] <= pick_hazard_i;
        hazard_wcb_q[pick_idx_o] <= pick_hazard_wcb_i;
      end

      if (sent_i) sent_q[sent_idx_i] <= 1'b1;

      // A system acquire keeps its old value here while it fences the banks
      if (fill_i) begin
        if (entry_q[fill_idx_i].acquire_fence) begin
          state_q[fill_idx_i] <= MISS_WAIT;
          entry_q[fill_idx_i].operand <= fill_word_i;
          answered_q[fill_idx_i] <= 1'b1;
          sent_q[fill_idx_i] <= 1'b0;
          if (fill_err_i) err_q[fill_idx_i] <= 1'b1;
        end else begin
          state_q[fill_idx_i] <= MISS_FILL;
        end
      end

      if (fence_rsp_i) begin
        bank_wait_q[fence_idx_i][fence_bank_i] <= 1'b0;
        if (fence_err_i) err_q[fence_idx_i] <= 1'b1;
        if (bank_wait_q[fence_idx_i] == (NumBanks'(1) << fence_bank_i)) begin
          if (entry_q[fence_idx_i].release_fence) begin
            state_q[fence_idx_i] <= MISS_WAIT;
            entry_q[fence_idx_i].release_fence <= 1'b0;
          end else begin
            state_q[fence_idx_i] <= MISS_DONE;
          end
        end
      end

      if (retire_i) begin
        state_q[retire_idx_i] <= MISS_FREE;
        slot_held_q[retire_idx_i] <= 1'b0;
      end

      if (fill_done_i) state_q[fill_done_idx_i] <= MISS_FREE;

      // The fields and flags are written into the first free entry in every
      // cycle, so the allocation, which is decided late in stage 1, only
      // enables the state. A free entry's fields and flags are never read,
      // and each value given here is the one the allocation would write.
      for (int unsigned i = 0; i < MissEntries; i++) begin
        if (free_vec[i] && (alloc_idx_o == MissIdxW'(i))) begin
          entry_q[i]      <= alloc_entry_i;
          no_install_q[i] <= alloc_no_install_i;
          covered_q[i]    <= 1'b0;
          slot_held_q[i]  <= alloc_slot_i;
          sent_q[i]       <= 1'b0;
          err_q[i]        <= 1'b0;
          answered_q[i]   <= 1'b0;
          hazard_q[i]     <= alloc_hazard_i;
          hazard_wcb_q[i] <= alloc_hazard_wcb_i;
          bank_wait_q[i]  <= (alloc_entry_i.kind == MISS_FENCE) ? '1 : '0;
        end
      end

      if (alloc_i) state_q[alloc_idx_o] <= alloc_out_i ? MISS_OUT : MISS_WAIT;
    end
  end

  // Waiter table
  logic [WaiterEntries-1:0] waiter_free_vec;
  logic [WaiterEntries-1:0] waiter_match_vec;
  logic [WaiterIdxW-1:0]    waiter_alloc_idx;
  logic [WaiterIdxW-1:0]    waiter_replay_idx;

  always_comb begin
    for (int unsigned i = 0; i < WaiterEntries; i++) begin
      waiter_free_vec[i] = !waiter_valid_q[i];
      waiter_match_vec[i] = waiter_valid_q[i] && (waiter_entry_q[i] == replay_idx_i);
    end
  end

  assign waiter_alloc_idx = WaiterIdxW'(lowest_set(32'(waiter_free_vec)));
  assign waiter_replay_idx = WaiterIdxW'(lowest_set(32'(waiter_match_vec)));

  assign waiter_free_o = (waiter_free_vec != '0);
  assign replay_found_o = (waiter_match_vec != '0);
  assign replay_tag_o = waiter_tag_q[waiter_replay_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiter_valid_q <= '0;
      for (int unsigned i = 0; i < WaiterEntries; i++) begin
        waiter_entry_q[i] <= '0;
        waiter_tag_q[i]   <= '0;
      end
    end else begin
      if (replay_take_i) waiter_valid_q[waiter_replay_idx] <= 1'b0;
      if (join_i) begin
        waiter_valid_q[waiter_alloc_idx] <= 1'b1;
        waiter_entry_q[waiter_alloc_idx] <= join_idx_i;
        waiter_tag_q[waiter_alloc_idx]   <= join_tag_i;
      end
    end
  end

  for (genvar i = 0; i < MissEntries; i++) begin : g_view
    assign entry_o[i] = entry_q[i];
  end

  assign no_install_o = no_install_q;
  assign hazard_o = hazard_q;
  assign err_o = err_q;
  assign sent_o = sent_q;
  assign bank_fence_o = bank_fence_vec;

  always_comb begin
    for (int unsigned i = 0; i < MissEntries; i++) out_o[i] = (state_q[i] == MISS_OUT);
  end

`ifndef SYNTHESIS
  joinable_unique_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(joinable_vec));
  alloc_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> (free_vec != '0));
  slots_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(slots_used_q) <= SyncSlots);
  slot_take_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_take |-> slot_free_o || slot_give);
  join_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) join_i |-> waiter_free_o);
  join_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      join_i |-> read_vec[join_idx_i] && !no_install_q[join_idx_i]);
  pick_waiting_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick.valid |-> (state_q[pick.idx] == MISS_WAIT));
  pick_take_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_take_i |-> pick_valid_o);
  fill_out_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_i |-> (state_q[fill_idx_i] == MISS_OUT) && (entry_q[fill_idx_i].kind != MISS_FENCE) &&
      !bank_fence_vec[fill_idx_i]);
  fill_sent_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_i |-> sent_q[fill_idx_i]);
  fence_out_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fence_rsp_i |-> (state_q[fence_idx_i] == MISS_OUT) && bank_fence_vec[fence_idx_i] &&
      bank_wait_q[fence_idx_i][fence_bank_i]);
  held_atomic_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_i && entry_q[fill_idx_i].acquire_fence |-> slot_held_q[fill_idx_i]);
  retire_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_i |-> !free_vec[retire_idx_i]);
  fill_done_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_done_i |-> (state_q[fill_done_idx_i] == MISS_FILL) && (entry_q[fill_done_idx_i].kind == MISS_READ));
  retire_not_fill_done_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire_i && fill_done_i |-> (retire_idx_i != fill_done_idx_i));
  free_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(free_count_q) == $countones(free_vec));
  replay_take_found_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) replay_take_i |-> replay_found_o);

  for (genvar w = 0; w < WaiterEntries; w++) begin : g_waiter_assert
    waiter_owner_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        waiter_valid_q[w] |-> read_vec[waiter_entry_q[w]]);
  end
`endif

endmodule
