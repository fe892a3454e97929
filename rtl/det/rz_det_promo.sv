// Promotion buffer of the scope-mismatch detector. It holds the responses of
// acquires that wait for drains, num_cu rows of sync_slots entries, each with
// the drains it still waits for. A response leaves oldest first once its wait
// set is empty, and then sets the seen bit its acquire earned in the table.
module rz_det_promo
  import rz_pkg::*;
  import rz_det_pkg::*;
#(
    parameter int unsigned NumCu = 16,
    parameter int unsigned Slots = 4,
    parameter int unsigned SetW = 3,
    parameter type xrsp_t = rz_xrsp_t,
    localparam int unsigned Entries = NumCu * Slots,
    localparam int unsigned EntryW = rz_clog2(Entries)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [BankIdW-1:0] bank_index_i,

    // Parking in D
    input  logic                 alloc_i,          // park the D-stage response
    input  logic [    CuIdW-1:0] alloc_cu_i,       // acquiring CU
    input  logic                 alloc_fence_i,    // response of an acquire fence
    input  logic [   TxnIdW-1:0] alloc_id_i,       // transaction id of the response
    input  logic                 alloc_inval_i,    // invalidate flag
    input  logic [    NumCu-1:0] alloc_current_i,  // waits for the outstanding drain
    input  logic [    NumCu-1:0] alloc_fresh_i,    // waits for the next drain
    input  logic [DetHalves-1:0] alloc_seen_i,     // halves whose seen bit it sets
    input  logic [     SetW-1:0] alloc_set_i,      // table entry of the seen bit
    input  logic [  DetWayW-1:0] alloc_way_i,
    output logic                 alloc_room_o,     // the CU has a free entry
    output logic [   EntryW-1:0] alloc_slot_o,     // entry taken by alloc_i

    // Drain-done in D
    input  logic             done_i,
    input  logic [CuIdW-1:0] done_cu_i,
    output logic [NumCu-1:0] wait_o,       // CUs some entry waits on
    output logic [NumCu-1:0] fresh_wait_o, // CUs some entry waits on for a fresh drain

    // Table writes in D that cancel a seen bit
    input logic                 cancel_write_i,  // atomic write by cancel_cu_i
    input logic                 cancel_evict_i,  // entry replaced
    input logic [    CuIdW-1:0] cancel_cu_i,
    input logic [     SetW-1:0] cancel_set_i,
    input logic [  DetWayW-1:0] cancel_way_i,
    input logic [DetHalves-1:0] cancel_halves_i,

    // Old value of a parked atomic, from A
    input logic              park_valid_i,
    input logic [EntryW-1:0] park_slot_i,
    input logic [ WordW-1:0] park_data_i,

    // Responses leaving
    output logic              rsp_valid_o,
    input  logic              rsp_ready_i,
    output logic  [CuIdW-1:0] rsp_cu_o,
    output xrsp_t             rsp_o,

    // Seen bit set by the response that leaves, without this cycle's cancels
    output logic                 seen_valid_o,
    output logic [    CuIdW-1:0] seen_cu_o,
    output logic [     SetW-1:0] seen_set_o,
    output logic [  DetWayW-1:0] seen_way_o,
    output logic [DetHalves-1:0] seen_halves_o
);

  localparam int unsigned Pairs = Entries * (Entries - 1) / 2;

  typedef logic [NumCu-1:0] cu_mask_t;

  // Owner of each entry
  function automatic logic [CuIdW-1:0] owner(int unsigned entry);
    return CuIdW'(entry / Slots);
  endfunction

  // Age pair (a, b), a < b, set when a was parked before b
  function automatic int unsigned pair_index(int unsigned a, int unsigned b);
    if (a >= b) return 0;
    return a * Entries - (a * (a + 1)) / 2 + (b - a - 1);
  endfunction

  // Entry state
  logic     [  Entries-1:0] valid_q;
  logic     [  Entries-1:0] ready_q;
  logic     [  Entries-1:0] fence_q;
  logic     [  Entries-1:0] inval_q;
  logic     [   TxnIdW-1:0] id_q         [Entries];
  cu_mask_t                 current_q    [Entries];
  cu_mask_t                 fresh_q      [Entries];
  logic     [DetHalves-1:0] seen_halves_q[Entries];
  logic     [     SetW-1:0] seen_set_q   [Entries];
  logic     [  DetWayW-1:0] seen_way_q   [Entries];
  logic     [    Pairs-1:0] age_q;

  // Output register
  logic                     out_valid_q;
  logic     [   EntryW-1:0] out_index_q;
  logic     [    CuIdW-1:0] out_cu_q;
  logic                     out_fence_q;
  logic                     out_inval_q;
  logic     [   TxnIdW-1:0] out_id_q;
  logic                     take;

  assign take = out_valid_q && rsp_ready_i;

  // Lowest free entry in the acquiring CU's row, one-hot and then encoded
  logic [Entries-1:0] alloc_onehot;

  always_comb begin
    for (int unsigned c = 0; c < NumCu; c++) begin
      logic taken;
      taken = (alloc_cu_i != CuIdW'(c));
      for (int unsigned k = 0; k < Slots; k++) begin
        alloc_onehot[c*Slots+k] = !taken && !valid_q[c*Slots+k];
        taken = taken || !valid_q[c*Slots+k];
      end
    end
  end

  always_comb begin
    alloc_slot_o = '0;
    for (int unsigned p = 0; p < Entries; p++) begin
      if (alloc_onehot[p]) alloc_slot_o = alloc_slot_o | EntryW'(p);
    end
  end

  assign alloc_room_o = (alloc_onehot != '0);

  // Waits
  always_comb begin
    wait_o = '0;
    fresh_wait_o = '0;
    for (int unsigned p = 0; p < Entries; p++) begin
      if (valid_q[p]) begin
        wait_o = wait_o | current_q[p] | fresh_q[p];
        fresh_wait_o = fresh_wait_o | fresh_q[p];
      end
    end
  end

  // Seen targets after this cycle's cancels
  logic [DetHalves-1:0] seen_halves_next[Entries];

  always_comb begin
    for (int unsigned p = 0; p < Entries; p++) begin
      seen_halves_next[p] = seen_halves_q[p];
      if ((seen_set_q[p] == cancel_set_i) && (seen_way_q[p] == cancel_way_i)) begin
        if (cancel_evict_i) seen_halves_next[p] = '0;
        if (cancel_write_i && (cancel_cu_i != owner(p))) begin
          seen_halves_next[p] = seen_halves_next[p] & ~cancel_halves_i;
        end
      end
    end
  end

  // Oldest entry that may leave
  logic [Entries-1:0] eligible;
  logic [Entries-1:0] oldest;
  logic               pick;
  logic [ EntryW-1:0] pick_index;
  logic [  CuIdW-1:0] pick_cu;

  always_comb begin
    for (int unsigned p = 0; p < Entries; p++) begin
      eligible[p] = valid_q[p] && ready_q[p] && (current_q[p] == '0) && (fresh_q[p] == '0) &&
          !(out_valid_q && (out_index_q == EntryW'(p)));
    end
  end

  // Entries parked before entry p
  function automatic logic [Entries-1:0] older_than(logic [Pairs-1:0] age, int unsigned p);
    logic [Entries-1:0] older;
    for (int unsigned q = 0; q < Entries; q++) begin
      if (q < p) older[q] = age[pair_index(q, p)];
      else if (q > p) older[q] = !age[pair_index(p, q)];
      else older[q] = 1'b0;
    end
    return older;
  endfunction

  for (genvar p = 0; p < Entries; p++) begin : g_oldest
    assign oldest[p] = eligible[p] && ((eligible & older_than(age_q, p)) == '0);
  end

  // The oldest entry is one-hot, so its fields are ORed together
  logic              pick_fence;
  logic              pick_inval;
  logic [TxnIdW-1:0] pick_id;

  always_comb begin
    pick_index = '0;
    pick_cu = '0;
    pick_fence = 1'b0;
    pick_inval = 1'b0;
    pick_id = '0;
    for (int unsigned p = 0; p < Entries; p++) begin
      if (oldest[p]) begin
        pick_index = pick_index | EntryW'(p);
        pick_cu = pick_cu | owner(p);
        pick_fence = pick_fence | fence_q[p];
        pick_inval = pick_inval | inval_q[p];
        pick_id = pick_id | id_q[p];
      end
    end
  end

  assign pick = (eligible != '0) && (!out_valid_q || rsp_ready_i);

  // Entry updates
  cu_mask_t done_mask;

  assign done_mask = done_i ? cu_mask_t'(1) << done_cu_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      ready_q <= '0;
      fence_q <= '0;
      inval_q <= '0;
      for (int unsigned p = 0; p < Entries; p++) begin
        id_q[p]          <= '0;
        current_q[p]     <= '0;
        fresh_q[p]       <= '0;
        seen_halves_q[p] <= '0;
        seen_set_q[p]    <= '0;
        seen_way_q[p]    <= '0;
      end
    end else begin
      for (int unsigned p = 0; p < Entries; p++) begin
        seen_halves_q[p] <= seen_halves_next[p];

        // A fresh drain is sent as the current one completes
        current_q[p] <= (current_q[p] & ~done_mask) | (fresh_q[p] & done_mask);
        fresh_q[p] <= fresh_q[p] & ~done_mask;

        if (park_valid_i && (park_slot_i == EntryW'(p))) ready_q[p] <= 1'b1;
        if (take && (out_index_q == EntryW'(p))) valid_q[p] <= 1'b0;

        // The free entry that alloc_i would take is written every cycle,
        // because only valid_q may wait for the park decision, which comes
        // late. Nothing reads an entry's fields while it is not valid.
        if (alloc_i && alloc_onehot[p]) valid_q[p] <= 1'b1;
        if (alloc_onehot[p]) begin
          ready_q[p]       <= alloc_fence_i;
          fence_q[p]       <= alloc_fence_i;
          id_q[p]          <= alloc_id_i;
          inval_q[p]       <= alloc_inval_i;
          current_q[p]     <= alloc_current_i;
          fresh_q[p]       <= alloc_fresh_i;
          seen_halves_q[p] <= alloc_seen_i;
          seen_set_q[p]    <= alloc_set_i;
          seen_way_q[p]    <= alloc_way_i;
        end
      end
    end
  end

  // Age pairs: every parked entry is older than the new one. Like the fields,
  // the pairs of the free entry are written whether or not it is taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      for (int unsigned a = 0; a < Entries; a++) begin
        for (int unsigned b = a + 1; b < Entries; b++) begin
          if (alloc_onehot[a]) age_q[pair_index(a, b)] <= 1'b0;
          if (alloc_onehot[b]) age_q[pair_index(a, b)] <= 1'b1;
        end
      end
    end
  end

  // Output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_index_q <= '0;
      out_cu_q    <= '0;
      out_fence_q <= 1'b0;
      out_inval_q <= 1'b0;
      out_id_q    <= '0;
    end else if (pick) begin
      out_valid_q <= 1'b1;
      out_index_q <= pick_index;
      out_cu_q    <= pick_cu;
      out_fence_q <= pick_fence;
      out_inval_q <= pick_inval;
      out_id_q    <= pick_id;
    end else if (take) begin
      out_valid_q <= 1'b0;
    end
  end

  // Old values, read as the entry is picked
  logic [WordW-1:0] old_value;

  rz_ram_1r1w #(
      .Depth(Entries),
      .Width(WordW)
  ) u_old_values (
      .clk_i  (clk_i),
      .we_i   (park_valid_i),
      .waddr_i(park_slot_i),
      .wdata_i(park_data_i),
      .re_i   (pick),
      .raddr_i(pick_index),
      .rdata_o(old_value)
  );

  always_comb begin
    rsp_o                 = '0;
    rsp_o.kind            = out_fence_q ? RZ_XRSP_FENCE : RZ_XRSP_ATOMIC;
    rsp_o.bank            = bank_index_i;
    rsp_o.id              = out_id_q;
    rsp_o.data[WordW-1:0] = out_fence_q ? '0 : old_value;
    rsp_o.inval           = out_inval_q;
  end

  assign rsp_valid_o = out_valid_q;
  assign rsp_cu_o = out_cu_q;

  // Seen bit. The cancels of this cycle come from the access in D, whose
  // commit is late, so the slice applies them a cycle later with the table
  // write.
  assign seen_halves_o = seen_halves_q[out_index_q];
  assign seen_valid_o = take && (seen_halves_o != '0);
  assign seen_cu_o = out_cu_q;
  assign seen_set_o = seen_set_q[out_index_q];
  assign seen_way_o = seen_way_q[out_index_q];

`ifndef SYNTHESIS
  logic [Entries-1:0] own_wait;
  logic [Entries-1:0] both_waits;

  always_comb begin
    for (int unsigned p = 0; p < Entries; p++) begin
      own_wait[p] = valid_q[p] &&
          (((current_q[p] | fresh_q[p]) & (cu_mask_t'(1) << owner(p))) != '0);
      both_waits[p] = valid_q[p] && ((current_q[p] & fresh_q[p]) != '0);
    end
  end

  no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> alloc_room_o);
  alloc_free_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> $onehot(
      alloc_onehot
  ) && !valid_q[alloc_slot_o]);
  alloc_has_wait_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_i |-> (alloc_current_i | alloc_fresh_i) != '0);
  park_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      park_valid_i |-> valid_q[park_slot_i] && !ready_q[park_slot_i] && !fence_q[park_slot_i]);
  leave_empty_wait_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take |-> valid_q[out_index_q] && ready_q[out_index_q] &&
      (current_q[out_index_q] == '0) && (fresh_q[out_index_q] == '0));
  leave_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_cu_o
  ) && $stable(
      rsp_o
  ));
  no_own_wait_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) own_wait == '0);
  one_wait_kind_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) both_waits == '0);
  done_not_with_alloc_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(done_i && alloc_i));
  oldest_onehot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(oldest));
`endif

endmodule
