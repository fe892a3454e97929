// L1 write-combining buffer
// Stores merge by line into an open entry. An entry is closed when it is
// queued for the network and stays allocated until the bank acknowledges it,
// so the entry index is also the write id and the drain engine can wait on
// entries alone. A closed entry takes no merges, which keeps a queued write
// from picking up stores that arrived after a load queued behind it.
module rz_l1_wcb
  import rz_pkg::*;
  import rz_l1_pkg::*;
#(
    parameter int unsigned NumBanks = 8,
    localparam int unsigned BankW = (NumBanks > 1) ? $clog2(NumBanks) : 1
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,

    // Store from the pipeline
    input  logic                    store_i,
    input  line_t                   store_line_i,
    input  logic [LineBytes-1:0]    store_mask_i,
    input  logic [LineW-1:0]        store_data_i,
    output logic                    free_o,

    // Lookup of the line in the tag stage
    input  line_t                   s1_line_i,
    output logic                    s1_open_hit_o,
    output logic [WcbIdxW-1:0]      s1_open_idx_o,
    output logic                    s1_reserved_hit_o,
    output logic [WcbIdxW-1:0]      s1_reserved_idx_o,

    // Lookup of the line being queued from the side
    input  line_t                   side_line_i,
    output logic                    side_open_hit_o,
    output logic [WcbIdxW-1:0]      side_open_idx_o,
    output logic                    side_reserved_hit_o,
    output logic [WcbIdxW-1:0]      side_reserved_idx_o,
    output logic                    side_normal_hit_o,

    // Entry to drain next
    input  logic [4:0]              cfg_high_water_i,
    input  logic [15:0]             cfg_age_limit_i,
    input  logic                    store_wait_i,
    output logic                    pick_valid_o,
    output logic [WcbIdxW-1:0]      pick_idx_o,
    output line_t                   pick_all_line_o,
    output line_t                   pick_rest_line_o,
    output logic                    pick_rest_o,

    // Close an open entry into a bank queue
    input  logic                    close_i,
    input  logic [WcbIdxW-1:0]      close_idx_i,
    input  logic                    close_reserved_i,
    input  logic                    close_drain_i,
    input  logic                    close_hazard_i,
    input  logic [WcbIdxW-1:0]      close_hazard_idx_i,

    // Sent on the network
    input  logic                    send_i,
    input  logic [WcbIdxW-1:0]      send_idx_i,
    input  logic                    send_reserved_i,

    // Acknowledged by the bank
    input  logic                    ack_i,
    input  logic [WcbIdxW-1:0]      ack_idx_i,

    // Drain snapshot
    input  logic                    snapshot_i,
    output logic                    snap_any_o,

    // Entry view
    output wcb_state_e              state_o    [WcbEntries],
    output line_t                   line_o     [WcbEntries],
    output logic [LineBytes-1:0]    mask_o     [WcbEntries],
    output logic [LineW-1:0]        data_o     [WcbEntries],
    output logic [WcbEntries-1:0]   snap_o,
    output logic [WcbEntries-1:0]   drain_line_o,
    output logic [WcbEntries-1:0]   hazard_o,
    output logic [NumBanks-1:0]     bank_busy_o
);

  wcb_state_e           state_q       [WcbEntries];
  line_t                line_q        [WcbEntries];
  logic [LineBytes-1:0] mask_q        [WcbEntries];
  logic [AgeW-1:0]      age_q         [WcbEntries];
  logic [WcbEntries-1:0] snap_q;
  logic [WcbEntries-1:0] drain_line_q;
  logic [WcbEntries-1:0] hazard_q;
  logic [WcbIdxW-1:0]   hazard_idx_q  [WcbEntries];
  logic [WcbEntries-1:0] older_q      [WcbEntries];

  function automatic logic [BankW-1:0] slot_bank_of(logic [BankW-1:0] low_bits);
    return (NumBanks > 1) ? low_bits : '0;
  endfunction

  function automatic logic is_reserved(wcb_state_e state);
    return (state == WCB_QUEUED_R) || (state == WCB_SENT_R);
  endfunction

  function automatic logic is_normal(wcb_state_e state);
    return (state == WCB_QUEUED_N) || (state == WCB_SENT_N);
  endfunction

  // Line lookups
  logic [WcbEntries-1:0] free_vec;
  logic [WcbEntries-1:0] open_vec;
  logic [WcbEntries-1:0] store_open_vec;
  logic [WcbEntries-1:0] s1_open_vec;
  logic [WcbEntries-1:0] s1_reserved_vec;
  logic [WcbEntries-1:0] side_open_vec;
  logic [WcbEntries-1:0] side_reserved_vec;
  logic [WcbEntries-1:0] side_normal_vec;

  always_comb begin
    for (int unsigned i = 0; i < WcbEntries; i++) begin
      free_vec[i] = (state_q[i] == WCB_FREE);
      open_vec[i] = (state_q[i] == WCB_OPEN);
      store_open_vec[i] = open_vec[i] && (line_q[i] == store_line_i);
      s1_open_vec[i] = open_vec[i] && (line_q[i] == s1_line_i);
      s1_reserved_vec[i] = is_reserved(state_q[i]) && (line_q[i] == s1_line_i);
      side_open_vec[i] = open_vec[i] && (line_q[i] == side_line_i);
      side_reserved_vec[i] = is_reserved(state_q[i]) && (line_q[i] == side_line_i);
      side_normal_vec[i] = is_normal(state_q[i]) && (line_q[i] == side_line_i);
    end
  end

  function automatic logic [WcbIdxW-1:0] first_index(logic [WcbEntries-1:0] vec);
    return WcbIdxW'(lowest_set(32'(vec)));
  endfunction

  assign free_o = (free_vec != '0);
  assign s1_open_hit_o = (s1_open_vec != '0);
  assign s1_open_idx_o = first_index(s1_open_vec);
  assign s1_reserved_hit_o = (s1_reserved_vec != '0);
  assign s1_reserved_idx_o = first_index(s1_reserved_vec);
  assign side_open_hit_o = (side_open_vec != '0);
  assign side_open_idx_o = first_index(side_open_vec);
  assign side_reserved_hit_o = (side_reserved_vec != '0);
  assign side_reserved_idx_o = first_index(side_reserved_vec);
  assign side_normal_hit_o = (side_normal_vec != '0);

  // Drain pick: snapshot lines first, then lines past the age limit, then
  // the oldest open line while the buffer is above the high-water mark
  // A high-water mark of 16 or more never trips, so a store that finds every
  // entry open would wait for ever without the age drain. We drain the
  // oldest line for it, but only while nothing else is already on its way
  // to free an entry.
  function automatic logic [WcbIdxW:0] drain_choice(logic [WcbEntries-1:0] snapped,
                                                    logic [WcbEntries-1:0] aged,
                                                    logic [WcbEntries-1:0] oldest, logic trip);
    if (snapped != '0) return {1'b1, first_index(snapped)};
    if (aged != '0) return {1'b1, first_index(aged)};
    return {trip && (oldest != '0), first_index(oldest)};
  endfunction

  // The pick is registered, so it is worked out a cycle ahead, once over
  // every open line and once without the line in the pick. The second
  // applies when that line is closed in this cycle, which is known late in
  // stage 1, so both are registered and the registered close picks between
  // them in the next cycle.
  logic [WcbEntries-1:0] aged_q;
  logic                  all_valid_q;
  logic [WcbIdxW-1:0]    all_idx_q;
  line_t                 all_line_q;
  logic                  rest_valid_q;
  logic [WcbIdxW-1:0]    rest_idx_q;
  line_t                 rest_line_q;
  logic                  pick_closed_q;
  logic                  pick_valid;
  logic [WcbIdxW-1:0]    pick_idx;
  logic [WcbEntries-1:0] pick_mask;
  logic [WcbEntries-1:0] open_rest;
  logic [WcbIdxW:0]      open_count;
  logic [WcbIdxW:0]      rest_count;
  logic [WcbEntries-1:0] snap_open_vec;
  logic [WcbEntries-1:0] oldest_vec;
  logic [WcbEntries-1:0] oldest_rest;
  logic                  trip_all;
  logic                  trip_rest;
  logic [WcbIdxW:0]      choice_all;
  logic [WcbIdxW:0]      choice_rest;
  logic                  pick_closed;
  logic                  age_limit_on;

  always_comb begin
    open_count = '0;
    for (int unsigned i = 0; i < WcbEntries; i++) begin
      pick_mask[i] = pick_valid && (pick_idx == WcbIdxW'(i));
      open_count = open_count + (WcbIdxW + 1)'(open_vec[i]);
    end
    open_rest = open_vec & ~pick_mask;
    rest_count = open_count - (WcbIdxW + 1)'((open_vec & pick_mask) != '0);
    for (int unsigned i = 0; i < WcbEntries; i++) begin
      oldest_vec[i] = open_vec[i] && ((open_vec & older_q[i]) == '0);
      oldest_rest[i] = open_rest[i] && ((open_rest & older_q[i]) == '0);
    end
  end

  assign snap_open_vec = snap_q & open_vec;
  assign trip_all = (5'(open_count) > cfg_high_water_i) || (store_wait_i && (open_vec == '1));
  assign trip_rest = (5'(rest_count) > cfg_high_water_i) || (store_wait_i && (open_rest == '1));
  assign choice_all = drain_choice(snap_open_vec, aged_q & open_vec, oldest_vec, trip_all);
  assign choice_rest = drain_choice(snap_q & open_rest, aged_q & open_rest, oldest_rest, trip_rest);
  assign pick_closed = close_i && pick_valid && (close_idx_i == pick_idx);
  assign pick_valid = pick_closed_q ? rest_valid_q : all_valid_q;
  assign pick_idx = pick_closed_q ? rest_idx_q : all_idx_q;

  // The aged flags are set a cycle ahead too: a line whose age has reached
  // the limit is past it in the next cycle. An age saturates at all ones,
  // which still reaches a limit of all ones.
  assign age_limit_on = (cfg_age_limit_i != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aged_q        <= '0;
      all_valid_q   <= 1'b0;
      all_idx_q     <= '0;
      all_line_q    <= '0;
      rest_valid_q  <= 1'b0;
      rest_idx_q    <= '0;
      rest_line_q   <= '0;
      pick_closed_q <= 1'b0;
    end else begin
      for (int unsigned i = 0; i < WcbEntries; i++) begin
        aged_q[i] <= open_vec[i] && age_limit_on && (age_q[i] >= cfg_age_limit_i);
      end
      all_valid_q   <= choice_all[WcbIdxW];
      all_idx_q     <= choice_all[WcbIdxW-1:0];
      all_line_q    <= line_q[choice_all[WcbIdxW-1:0]];
      rest_valid_q  <= choice_rest[WcbIdxW];
      rest_idx_q    <= choice_rest[WcbIdxW-1:0];
      rest_line_q   <= line_q[choice_rest[WcbIdxW-1:0]];
      pick_closed_q <= pick_closed;
    end
  end

  // A picked line that something else closed in the last cycle is no longer a
  // pick. Both candidate lines go out with the select, so that the line
  // compares do not wait for it.
  assign pick_valid_o = pick_valid && open_vec[pick_idx];
  assign pick_idx_o = pick_idx;
  assign pick_all_line_o = all_line_q;
  assign pick_rest_line_o = rest_line_q;
  assign pick_rest_o = pick_closed_q;

  // Store target: merge into the open entry of the line, else the first free one
  logic                  store_merge;
  logic [WcbEntries-1:0] first_free;
  logic [WcbEntries-1:0] store_sel;
  logic [WcbEntries-1:0] alloc_sel;

  always_comb begin
    for (int unsigned i = 0; i < WcbEntries; i++) first_free[i] = (first_index(free_vec) == WcbIdxW'(i)) && free_vec[i];
  end

  assign store_merge = (store_open_vec != '0);
  assign store_sel = store_i ? (store_merge ? store_open_vec : first_free) : '0;
  assign alloc_sel = (store_i && !store_merge) ? first_free : '0;

  // The mask and the data of a store are written one cycle late, from
  // registers, because the entry is known only late in stage 1 and enables
  // over 8,000 flops. Nothing reads them earlier. The next store comes two
  // cycles later at the soonest, and a line closed now is read for its flit
  // two cycles later at the soonest, after the bank pick.
  logic [WcbEntries-1:0] write_sel_q;
  logic [WcbEntries-1:0] write_fresh_q;
  logic [LineBytes-1:0]  write_mask_q;
  logic [LineW-1:0]      write_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_sel_q   <= '0;
      write_fresh_q <= '0;
    end else begin
      write_sel_q   <= store_sel;
      write_fresh_q <= alloc_sel;
    end
  end

  always_ff @(posedge clk_i) begin
    if (store_i) begin
      write_mask_q <= store_mask_i;
      write_data_q <= store_data_i;
    end
  end

  // Entry state
  // Every entry is written from its own decoded strobes, not at a computed
  // index, because Yosys's memory passes stall on an array with a write
  // port per byte.
  for (genvar i = 0; i < WcbEntries; i++) begin : g_entry
    logic             close_here;
    logic             send_here;
    logic             ack_here;
    logic [LineW-1:0] data_q;

    assign close_here = close_i && (close_idx_i == WcbIdxW'(i));
    assign send_here = send_i && (send_idx_i == WcbIdxW'(i));
    assign ack_here = ack_i && (ack_idx_i == WcbIdxW'(i));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[i]      <= WCB_FREE;
        line_q[i]       <= '0;
        mask_q[i]       <= '0;
        age_q[i]        <= '0;
        hazard_idx_q[i] <= '0;
        older_q[i]      <= '0;
        snap_q[i]       <= 1'b0;
        drain_line_q[i] <= 1'b0;
        hazard_q[i]     <= 1'b0;
      end else begin
        if (open_vec[i] && (age_q[i] != '1)) age_q[i] <= age_q[i] + 1'b1;
        if (ack_i && hazard_q[i] && (hazard_idx_q[i] == ack_idx_i)) hazard_q[i] <= 1'b0;
        if (snapshot_i) snap_q[i] <= !free_vec[i];

        older_q[i] <= older_q[i] & ~alloc_sel;
        if (alloc_sel[i]) begin
          state_q[i]  <= WCB_OPEN;
          line_q[i]   <= store_line_i;
          age_q[i]    <= '0;
          hazard_q[i] <= 1'b0;
          older_q[i]  <= open_vec & ~alloc_sel;
        end

        if (write_sel_q[i]) mask_q[i] <= (write_fresh_q[i] ? '0 : mask_q[i]) | write_mask_q;

        if (close_here) begin
          state_q[i]      <= close_reserved_i ? WCB_QUEUED_R : WCB_QUEUED_N;
          hazard_q[i]     <= close_hazard_i;
          drain_line_q[i] <= close_drain_i;
          hazard_idx_q[i] <= close_hazard_idx_i;
        end

        if (send_here) state_q[i] <= send_reserved_i ? WCB_SENT_R : WCB_SENT_N;

        if (ack_here) begin
          state_q[i]  <= WCB_FREE;
          snap_q[i]   <= 1'b0;
          hazard_q[i] <= 1'b0;
        end
      end
    end

    // Line data has no reset, because only allocated entries are read. It
    // is kept out of an array, which Yosys would take for a memory.
    always_ff @(posedge clk_i) begin
      for (int unsigned byte_idx = 0; byte_idx < LineBytes; byte_idx++) begin
        if (write_sel_q[i] && write_mask_q[byte_idx]) data_q[8*byte_idx+:8] <= write_data_q[8*byte_idx+:8];
      end
    end

    assign data_o[i] = data_q;
  end

  // Normal-lane writes that are not drain lines
  always_comb begin
    bank_busy_o = '0;
    for (int unsigned i = 0; i < WcbEntries; i++) begin
      if (((state_q[i] == WCB_QUEUED_N) || (state_q[i] == WCB_SENT_N)) && !drain_line_q[i]) begin
        bank_busy_o[slot_bank_of(line_q[i][BankW-1:0])] = 1'b1;
      end
    end
  end

  assign snap_any_o = (snap_q != '0);
  assign snap_o = snap_q;
  assign drain_line_o = drain_line_q;
  assign hazard_o = hazard_q;

  for (genvar i = 0; i < WcbEntries; i++) begin : g_view
    assign state_o[i] = state_q[i];
    assign line_o[i] = line_q[i];
    assign mask_o[i] = mask_q[i];
  end

`ifndef SYNTHESIS
  logic [WcbEntries-1:0] open_same_line[WcbEntries];

  always_comb begin
    for (int unsigned i = 0; i < WcbEntries; i++) begin
      for (int unsigned j = 0; j < WcbEntries; j++) begin
        open_same_line[i][j] = (i != j) && open_vec[i] && open_vec[j] && (line_q[i] == line_q[j]);
      end
    end
  end

  for (genvar i = 0; i < WcbEntries; i++) begin : g_assert
    one_open_per_line_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) open_same_line[i] == '0);
    hazard_target_reserved_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        hazard_q[i] && (state_q[i] != WCB_FREE) |-> is_reserved(state_q[hazard_idx_q[i]]));
  end

  pick_open_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_valid && !open_vec[pick_idx] |-> $past(close_i) && ($past(close_idx_i) == pick_idx));
  store_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_i |-> store_merge || free_o);
  late_write_apart_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (write_sel_q != '0) |-> !store_i);
  store_one_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(store_open_vec));
  reserved_is_drain_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_i && close_reserved_i |-> close_drain_i);
  close_open_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_i |-> open_vec[close_idx_i]);
  send_queued_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      send_i |-> (state_q[send_idx_i] == WCB_QUEUED_N) || (state_q[send_idx_i] == WCB_QUEUED_R));
  reserved_send_from_reserved_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      send_i && send_reserved_i |-> (state_q[send_idx_i] == WCB_QUEUED_R));
  ack_sent_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ack_i |-> (state_q[ack_idx_i] == WCB_SENT_N) || (state_q[ack_idx_i] == WCB_SENT_R));
  oldest_unique_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(oldest_vec));
  oldest_exists_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (open_vec != '0) |-> (oldest_vec != '0));
  one_reserved_per_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(side_reserved_vec));
`endif

endmodule
