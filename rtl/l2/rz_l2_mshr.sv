// Miss status holding registers of the L2 bank. Each of the 64 entries holds
// a line, the way reserved for it, and an ordered list of four targets kept in
// a target RAM at {entry, slot}. After the last fill beat the entry joins the
// ready set, and the replay engine feeds its targets back into the pipeline in
// order. Target 0 of a good fill installs the line, and the last target to
// leave D frees the entry. Freed entries go round-robin to CUs that were
// refused one before anyone else may take them, and a grant lasts until the
// CU's next access reaches D, used or not. An entry that completes a partial
// line keeps the line's dirty mask, so its fill skips those bytes.
module rz_l2_mshr
  import rz_pkg::*;
  import rz_l2_pkg::*;
#(
    parameter int unsigned NumCu = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // Address match, tag stage
    input  logic [LineAddrW-1:0] lookup_line_i,
    output logic                 lookup_hit_o,
    output logic [  MshrIdW-1:0] lookup_index_o,

    // Entry view, D stage
    input  logic [ MshrIdW-1:0] query_index_i,
    output logic [L2CountW-1:0] query_count_o,
    output logic                query_err_o,

    // Allocation offer, D stage
    input  logic [  CuIdW-1:0] alloc_cu_i,
    output logic               alloc_ok_o,
    output logic [MshrIdW-1:0] alloc_index_o,

    // Target write, D stage. It depends only on registered state, so the
    // RAM write starts before the hit decision is known.
    input logic target_valid_i,
    input logic target_join_i,

    // Commands, D stage
    input  logic                    alloc_i,
    input  logic    [LineAddrW-1:0] alloc_line_i,
    input  logic    [   L2WayW-1:0] alloc_way_i,
    input  logic                    alloc_merge_i,
    input  logic                    join_i,
    input  logic    [  MshrIdW-1:0] join_index_i,
    input  l2_req_t                 target_i,
    input  logic                    refuse_i,
    input  logic                    visit_i,
    input  logic    [    CuIdW-1:0] visit_cu_i,
    input  logic                    replay_done_i,
    input  logic    [  MshrIdW-1:0] replay_done_index_i,
    input  logic    [  L2SlotW-1:0] replay_done_slot_i,
    output logic                    replay_free_o,

    // Fill beats, written into the fill line one cycle after the query
    input  logic [  MshrIdW-1:0] fill_query_index_i,
    input  logic                 fill_i,
    input  logic [  MshrIdW-1:0] fill_index_i,
    input  logic                 fill_last_i,
    input  logic                 fill_err_i,
    output logic                 fill_merge_o,
    output logic [LineBytes-1:0] fill_keep_o,

    // Dirty mask of a merged line, read late and written after the allocation
    input logic                 keep_write_i,
    input logic [  MshrIdW-1:0] keep_index_i,
    input logic [LineBytes-1:0] keep_mask_i,

    // Replays into the tag stage
    output logic                  replay_valid_o,
    output l2_req_t               replay_target_o,
    output logic    [MshrIdW-1:0] replay_index_o,
    output logic    [L2SlotW-1:0] replay_slot_o,
    output logic    [ L2WayW-1:0] replay_way_o,
    output logic                  replay_err_o,
    output logic                  replay_install_o,
    output logic                  replay_merge_o,
    input  logic                  replay_ready_i,

    // Memory reads
    output logic                 rd_valid_o,
    input  logic                 rd_ready_i,
    output logic [LineAddrW-1:0] rd_line_o,
    output logic [  MshrIdW-1:0] rd_mshr_o,
    input  logic                 rd_block_i
);

  localparam int unsigned TargetAddrW = MshrIdW + L2SlotW;
  localparam int unsigned FreeW = MshrIdW + 1;
  localparam int unsigned CuW = (NumCu > 1) ? $clog2(NumCu) : 1;
  localparam int unsigned FifoCountW = $clog2(NumMshr + 1);

  typedef logic [MshrIdW-1:0] mshr_index_t;

  // Entries
  logic [  NumMshr-1:0] valid_q;
  logic [LineAddrW-1:0] line_q       [NumMshr];
  logic [   L2WayW-1:0] way_q        [NumMshr];
  logic [  NumMshr-1:0] filled_q;
  logic [  NumMshr-1:0] err_q;
  logic [  NumMshr-1:0] merge_q;
  logic [  NumMshr-1:0] queued_q;
  logic [ L2CountW-1:0] count_q      [NumMshr];
  logic [ L2CountW-1:0] next_q       [NumMshr];
  logic [    FreeW-1:0] free_count_q;

  // Address match
  logic [  NumMshr-1:0] lookup_match;

  always_comb begin
    lookup_index_o = '0;
    for (int unsigned i = 0; i < NumMshr; i++) begin
      lookup_match[i] = valid_q[i] && (line_q[i] == lookup_line_i);
      if (lookup_match[i]) lookup_index_o = MshrIdW'(i);
    end
  end

  assign lookup_hit_o  = (lookup_match != '0);
  assign query_count_o = count_q[query_index_i];
  assign query_err_o   = err_q[query_index_i];

  // Free entry and owed CUs
  logic [NumCu-1:0] owed_q;
  logic [NumCu-1:0] grant_q;
  logic [FreeW-1:0] grant_count;
  logic [NumCu-1:0] unused_owed_pick;
  logic [  CuW-1:0] owed_pick_index;
  logic             owed_any;
  logic             grant_owed;

  always_comb begin
    alloc_index_o = '0;
    for (int i = NumMshr - 1; i >= 0; i--) begin
      if (!valid_q[i]) alloc_index_o = MshrIdW'(i);
    end
    grant_count = '0;
    for (int unsigned c = 0; c < NumCu; c++) grant_count = grant_count + FreeW'(grant_q[c]);
  end

  logic unused_alloc_cu;
  assign unused_alloc_cu = ^alloc_cu_i;

  assign alloc_ok_o = (free_count_q != '0) &&
      (grant_q[alloc_cu_i[CuW-1:0]] || (free_count_q > grant_count));

  rz_rr_arb #(
      .N(NumCu)
  ) u_owed_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (owed_q),
      .advance_i    (grant_owed),
      .grant_o      (unused_owed_pick),
      .grant_idx_o  (owed_pick_index),
      .grant_valid_o(owed_any)
  );

  assign replay_free_o = replay_done_i &&
      ((L2CountW'(replay_done_slot_i) + 1'b1) == count_q[replay_done_index_i]);
  assign grant_owed = replay_free_o && owed_any;

  // A granted CU whose access is retried for another reason, or no longer
  // needs an entry, drops its grant at that visit. Holding it until the CU
  // commits left freed entries idle for a whole fill while its head waited on
  // a full target list, a walk turn or a drain. A later refusal makes the CU
  // owed again, and an owed CU that finds a free entry on its own is paid.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q  <= '0;
      grant_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCu; c++) begin
        if (visit_i && (visit_cu_i == CuIdW'(c))) begin
          grant_q[c] <= 1'b0;
          if (alloc_i) owed_q[c] <= 1'b0;
          if (refuse_i && !grant_q[c]) owed_q[c] <= 1'b1;
        end
      end
      if (grant_owed) begin
        grant_q[owed_pick_index] <= 1'b1;
        owed_q[owed_pick_index]  <= 1'b0;
      end
    end
  end

  // Ready set. A filled entry with targets to issue waits in ready_q until
  // the pick register takes it, and the head issues the targets of one entry
  // at a time. The pick is chosen a cycle ahead into a register, because the
  // 64-way arbiter and the head's last-issue compare do not fit one cycle
  // together. The pick only loads into an empty register, so the arbiter
  // never waits on the head.
  //
  // The round-robin pick is two find-first trees, one over the ready entries
  // at or above the pointer and one over all of them. The pointer moves one
  // past each pick. The carry chains of rz_rr_arb missed the clock here by
  // 0.6 ns even with the pick registered.
  logic        [NumMshr-1:0] ready_q;
  logic                      fill_push;
  logic                      join_push;
  logic                      pick_valid_q;
  mshr_index_t               pick_q;
  mshr_index_t               pick_pointer_q;
  logic        [NumMshr-1:0] ready_above;
  logic                      above_any;
  mshr_index_t               above_index;
  logic                      lowest_any;
  mshr_index_t               lowest_index;
  mshr_index_t               pick_index;
  logic                      pick_any;
  logic                      pick_load;
  logic                      head_valid_q;
  mshr_index_t               head_q;
  logic                      head_more;
  logic                      head_pop;
  logic                      head_load;
  logic                      issue;
  logic                      replay_valid_q;
  mshr_index_t               replay_index_q;
  logic        [L2SlotW-1:0] replay_slot_q;
  logic        [NumMshr-1:0] entry_more;

  always_comb begin
    for (int unsigned i = 0; i < NumMshr; i++) entry_more[i] = (next_q[i] != count_q[i]);
  end

  // The head pops in the cycle after its last issue. That leaves T one free
  // slot after each entry, so walk visits and drain lines on the reserved
  // lane are never locked out while many entries wait.
  assign head_more = head_valid_q && entry_more[head_q];
  assign issue = head_more && (!replay_valid_q || replay_ready_i);
  assign head_pop = head_valid_q && !head_more;
  assign head_load = !head_valid_q || head_pop;

  // A last beat and a join into a filled entry can land in one cycle, always
  // for different entries. A join re-queues a filled entry unless it is
  // still queued, and an entry popping from the head counts as no longer
  // queued.
  assign fill_push = fill_i && fill_last_i;
  assign join_push = join_i && filled_q[join_index_i] &&
      (!queued_q[join_index_i] || (head_pop && (head_q == join_index_i)));

  // Lowest set bit, as a tree of six levels
  function automatic logic [MshrIdW:0] first_set(logic [NumMshr-1:0] bits);
    logic        node_valid[2*NumMshr];
    mshr_index_t node_index[2*NumMshr];
    for (int unsigned i = 0; i < NumMshr; i++) begin
      node_valid[NumMshr+i] = bits[i];
      node_index[NumMshr+i] = MshrIdW'(i);
    end
    for (int unsigned n = NumMshr - 1; n >= 1; n--) begin
      node_valid[n] = node_valid[2*n] || node_valid[2*n+1];
      node_index[n] = node_valid[2*n] ? node_index[2*n] : node_index[2*n+1];
    end
    node_valid[0] = 1'b0;
    node_index[0] = '0;
    return {node_valid[1], node_index[1]};
  endfunction

  always_comb begin
    for (int unsigned i = 0; i < NumMshr; i++) begin
      ready_above[i] = ready_q[i] && (MshrIdW'(i) >= pick_pointer_q);
    end
  end

  assign {above_any, above_index} = first_set(ready_above);
  assign {lowest_any, lowest_index} = first_set(ready_q);
  assign pick_any = lowest_any;
  assign pick_index = above_any ? above_index : lowest_index;
  assign pick_load = pick_any && !pick_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q        <= '0;
      pick_valid_q   <= 1'b0;
      pick_q         <= '0;
      pick_pointer_q <= '0;
      head_valid_q   <= 1'b0;
      head_q         <= '0;
    end else begin
      if (fill_push) ready_q[fill_index_i] <= 1'b1;
      if (join_push) ready_q[join_index_i] <= 1'b1;
      if (pick_load) ready_q[pick_index] <= 1'b0;

      if (pick_load) begin
        pick_valid_q   <= 1'b1;
        pick_q         <= pick_index;
        pick_pointer_q <= pick_index + 1'b1;
      end else if (head_load) begin
        pick_valid_q <= 1'b0;
      end

      if (head_load) begin
        head_valid_q <= pick_valid_q;
        head_q       <= pick_q;
      end
    end
  end

  // Target RAM. A request that may allocate writes slot 0 of the free entry
  // it would get, and a request with a CAM hit writes the next slot of that
  // entry. Both slots are unused until the command below claims them, so a
  // write that is not followed by alloc_i or join_i changes nothing.
  logic                      target_write;
  logic                      target_room;
  logic    [TargetAddrW-1:0] target_waddr;
  l2_req_t                   target_rdata;

  assign target_room = target_join_i ?
      (!err_q[join_index_i] && (32'(count_q[join_index_i]) < L2Targets)) : (free_count_q != '0);
  assign target_write = target_valid_i && target_room;
  assign target_waddr = target_join_i ? {join_index_i, count_q[join_index_i][L2SlotW-1:0]} :
      {alloc_index_o, L2SlotW'(0)};

  rz_ram_1r1w #(
      .Depth(NumMshr * L2Targets),
      .Width($bits(l2_req_t))
  ) u_target_ram (
      .clk_i  (clk_i),
      .we_i   (target_write),
      .waddr_i(target_waddr),
      .wdata_i(target_i),
      .re_i   (issue),
      .raddr_i({head_q, next_q[head_q][L2SlotW-1:0]}),
      .rdata_o(target_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_valid_q <= 1'b0;
      replay_index_q <= '0;
      replay_slot_q  <= '0;
    end else if (issue) begin
      replay_valid_q <= 1'b1;
      replay_index_q <= head_q;
      replay_slot_q  <= next_q[head_q][L2SlotW-1:0];
    end else if (replay_ready_i) begin
      replay_valid_q <= 1'b0;
    end
  end

  assign replay_valid_o = replay_valid_q;
  assign replay_target_o = target_rdata;
  assign replay_index_o = replay_index_q;
  assign replay_slot_o = replay_slot_q;
  assign replay_way_o = way_q[replay_index_q];
  assign replay_err_o = err_q[replay_index_q];

  // Target 0 of a good fill installs the line. Every beat has landed by the
  // time the entry is ready, so err_q is final here.
  assign replay_install_o = (replay_slot_q == '0) && !err_q[replay_index_q];
  assign replay_merge_o = merge_q[replay_index_q];

  // Keep masks of merged lines. The mask is written two cycles after the
  // allocation and read in the cycle before each fill beat reaches D, which
  // is always later because the memory read leaves after the allocation.
  logic [LineBytes-1:0] keep_rdata;

  rz_ram_1r1w #(
      .Depth(NumMshr),
      .Width(LineBytes)
  ) u_keep_ram (
      .clk_i  (clk_i),
      .we_i   (keep_write_i),
      .waddr_i(keep_index_i),
      .wdata_i(keep_mask_i),
      .re_i   (merge_q[fill_query_index_i]),
      .raddr_i(fill_query_index_i),
      .rdata_o(keep_rdata)
  );

  assign fill_merge_o = merge_q[fill_index_i];
  assign fill_keep_o  = fill_merge_o ? keep_rdata : '0;

  // Memory reads in allocation order. The oldest waits in a head register,
  // so the bank's hold check and the read leave from flops. An allocation
  // goes straight to the head when nothing is queued ahead of it.
  logic                         rd_fifo_valid;
  mshr_index_t                  rd_fifo_head;
  logic                         rd_room;
  logic        [FifoCountW-1:0] unused_rd_count;
  logic                         rd_head_valid_q;
  mshr_index_t                  rd_head_q;
  logic        [ LineAddrW-1:0] rd_line_q;
  logic                         rd_head_free;
  logic                         rd_bypass;

  assign rd_head_free = !rd_head_valid_q || (rd_valid_o && rd_ready_i);
  assign rd_bypass = alloc_i && !rd_fifo_valid && rd_head_free;

  rz_fifo #(
      .data_t(mshr_index_t),
      .Depth (NumMshr)
  ) u_rd_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(alloc_i && !rd_bypass),
      .push_ready_o(rd_room),
      .push_data_i (alloc_index_o),
      .pop_valid_o (rd_fifo_valid),
      .pop_ready_i (rd_head_free),
      .pop_data_o  (rd_fifo_head),
      .count_o     (unused_rd_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_head_valid_q <= 1'b0;
      rd_head_q       <= '0;
      rd_line_q       <= '0;
    end else if (rd_head_free) begin
      rd_head_valid_q <= rd_fifo_valid || alloc_i;
      rd_head_q       <= rd_fifo_valid ? rd_fifo_head : alloc_index_o;
      rd_line_q       <= rd_fifo_valid ? line_q[rd_fifo_head] : alloc_line_i;
    end
  end

  assign rd_valid_o = enable_i && rd_head_valid_q && !rd_block_i;
  assign rd_line_o  = rd_line_q;
  assign rd_mshr_o  = rd_head_q;

  // Entry state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      filled_q     <= '0;
      err_q        <= '0;
      merge_q      <= '0;
      queued_q     <= '0;
      free_count_q <= FreeW'(NumMshr);
      for (int unsigned i = 0; i < NumMshr; i++) begin
        line_q[i]  <= '0;
        way_q[i]   <= '0;
        count_q[i] <= '0;
        next_q[i]  <= '0;
      end
    end else begin
      if (alloc_i && !replay_free_o) free_count_q <= free_count_q - 1'b1;
      else if (replay_free_o && !alloc_i) free_count_q <= free_count_q + 1'b1;

      if (issue) next_q[head_q] <= next_q[head_q] + 1'b1;
      if (head_pop) queued_q[head_q] <= 1'b0;
      if (fill_push) queued_q[fill_index_i] <= 1'b1;
      if (join_push) queued_q[join_index_i] <= 1'b1;

      if (join_i) count_q[join_index_i] <= count_q[join_index_i] + 1'b1;

      if (fill_i) begin
        if (fill_err_i) err_q[fill_index_i] <= 1'b1;
        if (fill_last_i) filled_q[fill_index_i] <= 1'b1;
      end

      if (replay_free_o) valid_q[replay_done_index_i] <= 1'b0;

      if (alloc_i) begin
        valid_q[alloc_index_o]  <= 1'b1;
        line_q[alloc_index_o]   <= alloc_line_i;
        way_q[alloc_index_o]    <= alloc_way_i;
        filled_q[alloc_index_o] <= 1'b0;
        err_q[alloc_index_o]    <= 1'b0;
        merge_q[alloc_index_o]  <= alloc_merge_i;
        count_q[alloc_index_o]  <= L2CountW'(1);
        next_q[alloc_index_o]   <= '0;
      end
    end
  end

`ifndef SYNTHESIS
  logic [NumMshr-1:0] alloc_match;

  always_comb begin
    for (int unsigned i = 0; i < NumMshr; i++) begin
      alloc_match[i] = valid_q[i] && (line_q[i] == alloc_line_i);
    end
  end

  lookup_unique_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lookup_match));
  alloc_free_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_i |-> !valid_q[alloc_index_o] && alloc_ok_o);
  alloc_new_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> alloc_match == '0);
  join_valid_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      join_i |-> valid_q[join_index_i] && (32'(count_q[join_index_i]) < L2Targets));
  alloc_target_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_i |-> target_write && !target_join_i);
  join_target_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) join_i |-> target_write && target_join_i);
  one_command_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {alloc_i, join_i, replay_done_i}
  ));
  fill_valid_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_i |-> valid_q[fill_index_i] && !filled_q[fill_index_i]);
  replay_valid_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      replay_done_i |-> valid_q[replay_done_index_i] && filled_q[replay_done_index_i]);
  free_not_queued_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      replay_free_o |-> !queued_q[replay_done_index_i] &&
      !(join_push && (join_index_i == replay_done_index_i)));
  free_count_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(free_count_q) == NumMshr - $countones(
      valid_q
  ));
  push_not_queued_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_push |-> !queued_q[fill_index_i] && !ready_q[fill_index_i]);
  pushes_apart_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_push && join_push |-> fill_index_i != join_index_i);
  pick_only_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_load |-> ready_q[pick_index] && valid_q[pick_index] && filled_q[pick_index] &&
      entry_more[pick_index]);
  queued_in_one_place_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!pick_valid_q || !ready_q[pick_q]) && (!head_valid_q || !ready_q[head_q]) &&
      (!pick_valid_q || !head_valid_q || (pick_q != head_q)));
  ready_is_queued_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ready_q & ~queued_q) == '0);
  rd_fifo_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i && !rd_bypass |-> rd_room);
  grant_backed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_count <= free_count_q);
  grant_not_owed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_q & owed_q) == '0);
  refuse_on_visit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refuse_i |-> visit_i && !alloc_i);
  granted_not_refused_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      refuse_i |-> !grant_q[visit_cu_i[CuW-1:0]]);
  grant_ends_at_visit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      visit_i && grant_q[visit_cu_i[CuW-1:0]] |=> !grant_q[$past(visit_cu_i[CuW-1:0])]);
  rd_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_head_valid_q && !(rd_valid_o && rd_ready_i) |=> rd_head_valid_q && $stable(
      rd_head_q
  ) && $stable(
      rd_line_q
  ));
  rd_head_current_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_head_valid_q |-> valid_q[rd_head_q] && (line_q[rd_head_q] == rd_line_q) &&
      !filled_q[rd_head_q]);

  // One install per allocation
  logic [NumMshr-1:0] installed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      installed_q <= '0;
    end else begin
      if (issue && (next_q[head_q] == '0)) installed_q[head_q] <= 1'b1;
      if (alloc_i) installed_q[alloc_index_o] <= 1'b0;
    end
  end

  one_install_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue && (next_q[head_q] == '0) |-> !installed_q[head_q]);

  // A fill beat of a merged line finds its keep mask written
  logic [NumMshr-1:0] keep_known_q;
  logic               keep_read_known_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_known_q      <= '0;
      keep_read_known_q <= 1'b0;
    end else begin
      if (alloc_i) keep_known_q[alloc_index_o] <= 1'b0;
      if (keep_write_i) keep_known_q[keep_index_i] <= 1'b1;
      keep_read_known_q <= keep_known_q[fill_query_index_i];
    end
  end

  keep_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_i && merge_q[fill_index_i] |-> keep_read_known_q);
  keep_for_merge_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      keep_write_i |-> valid_q[keep_index_i] && merge_q[keep_index_i] && !filled_q[keep_index_i]);
`endif

endmodule
