// L1 miss allocation, acquire and release sequencing, and bank queueing
// In stage 1 a load miss, atomic or fence takes a miss entry. Agent and
// system releases wait there for a drain, and acquire-type accesses wait for
// a sync slot. Anything else goes to its bank queue at once, behind the open
// WCB line of the same address. When stage 1 queues nothing, the cycle goes
// to a waiting entry or to a WCB line that must drain. A system-scope atomic
// with ordering comes back as a waiting entry for each fence to every bank.
module rz_l1_sequencer
  import rz_pkg::*;
  import rz_l1_pkg::*;
#(
    parameter int unsigned NumBanks = 8,
    localparam int unsigned BankW = (NumBanks > 1) ? $clog2(NumBanks) : 1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,

    // Stage 1
    input  logic                   s1_valid_i,
    // Stage 1 travels as one struct, and each unit reads its own fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input  stage_t                 s1_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   array_hit_i,

    // Miss table
    input  logic                   miss_joinable_i,
    input  logic                   waiter_free_i,
    input  logic [MissIdxW-1:0]    miss_alloc_idx_i,
    input  logic                   miss_slot_free_i,
    input  logic                   miss_pick_valid_i,
    input  logic [MissIdxW-1:0]    miss_pick_idx_i,
    input  miss_kind_e             miss_pick_kind_i,
    input  logic                   miss_pick_banks_i,
    input  line_t                  miss_pick_line_i,
    input  logic                   miss_side_normal_hit_i,
    output logic                   alloc_o,
    output miss_entry_t            alloc_entry_o,
    output logic                   alloc_out_o,
    output logic                   alloc_no_install_o,
    output logic                   alloc_slot_o,
    output logic                   join_o,
    output logic                   pick_take_o,
    output logic                   pick_done_o,
    output logic                   miss_alloc_hazard_o,
    output logic                   miss_pick_hazard_o,

    // WCB
    input  logic                   wcb_s1_open_hit_i,
    input  logic [WcbIdxW-1:0]     wcb_s1_open_idx_i,
    input  logic                   wcb_s1_reserved_hit_i,
    input  logic [WcbIdxW-1:0]     wcb_s1_reserved_idx_i,
    input  logic                   wcb_side_open_hit_i,
    input  logic [WcbIdxW-1:0]     wcb_side_open_idx_i,
    input  logic                   wcb_side_reserved_hit_i,
    input  logic [WcbIdxW-1:0]     wcb_side_reserved_idx_i,
    input  logic                   wcb_pick_valid_i,
    input  logic [WcbIdxW-1:0]     wcb_pick_idx_i,
    input  line_t                  wcb_pick_all_line_i,
    input  line_t                  wcb_pick_rest_line_i,
    input  logic                   wcb_pick_rest_i,
    input  logic [WcbEntries-1:0]  wcb_snap_i,
    input  wcb_state_e             wcb_state_i [WcbEntries],
    input  line_t                  wcb_line_i  [WcbEntries],
    output logic                   wcb_close_o,
    output logic [WcbIdxW-1:0]     wcb_close_idx_o,
    output logic                   wcb_close_reserved_o,
    output logic                   wcb_close_drain_o,
    output logic                   hazard_live_o,
    output logic [WcbIdxW-1:0]     hazard_idx_o,

    // Write acknowledgment this cycle
    input  logic                   ack_i,
    input  logic [WcbIdxW-1:0]     ack_idx_i,

    // Bank queues
    output logic [NumBanks-1:0]    normal_push_o,
    output issue_desc_t            normal_desc_o,
    output logic                   drain_push_o,
    output logic [BankW-1:0]       drain_bank_o
);

  function automatic logic [BankW-1:0] line_bank(logic [BankW-1:0] low_bits);
    return (NumBanks > 1) ? low_bits : '0;
  endfunction

  // Stage-1 decode
  line_t s1_line;
  logic  s1_load;
  logic  s1_atomic;
  logic  s1_fence;
  logic  s1_load_miss;
  logic  s1_join;
  logic  s1_load_alloc;
  logic  s1_fence_alloc;

  assign s1_line = s1_i.addr[AddrW-1:OffsetW];
  assign s1_load = s1_valid_i && (s1_i.op == OP_LOAD);
  assign s1_atomic = s1_valid_i && (s1_i.op == OP_ATOMIC);
  assign s1_fence = s1_valid_i && (s1_i.op == OP_FENCE);
  assign s1_load_miss = s1_load && !array_hit_i;
  assign s1_join = s1_load_miss && miss_joinable_i && waiter_free_i;
  assign s1_load_alloc = s1_load_miss && !s1_join;
  assign s1_fence_alloc = s1_fence && (s1_i.order != RZ_ORD_RELAXED);

  // New entry
  // A fence entry has no address, and its acquire half or a system-scope
  // release needs every bank. A system release atomic takes a sync slot for
  // its fences, because the banks may park any fence like an acquire.
  miss_entry_t entry;

  always_comb begin
    entry = '0;
    entry.addr = s1_i.addr;
    entry.tag = s1_i.tag;
    entry.amo = s1_i.amo;
    entry.size64 = s1_i.size64;
    entry.operand = s1_i.operand;
    entry.compare = s1_i.compare;
    entry.order = s1_i.order;
    entry.scope = s1_i.scope;
    if (s1_atomic) begin
      entry.kind = MISS_ATOMIC;
      entry.wait_drain = has_release(s1_i.order) && (s1_i.scope != RZ_SCOPE_WG);
      entry.release_fence = has_release(s1_i.order) && (s1_i.scope >= RZ_SCOPE_SYSTEM);
      entry.acquire_fence = has_acquire(s1_i.order) && (s1_i.scope >= RZ_SCOPE_SYSTEM);
      entry.needs_slot = has_acquire(s1_i.order) || entry.release_fence;
    end else if (s1_fence) begin
      entry.kind = MISS_FENCE;
      entry.addr = '0;
      entry.wait_drain = has_release(s1_i.order);
      entry.bank_part = has_acquire(s1_i.order) ||
          (has_release(s1_i.order) && (s1_i.scope >= RZ_SCOPE_SYSTEM));
      entry.needs_slot = entry.bank_part;
    end else begin
      entry.kind = MISS_READ;
      entry.addr = {s1_line, OffsetW'(0)};
    end
  end

  logic s1_direct;
  logic s1_enqueue;
  logic s1_write_ahead;
  logic s1_reserved_live;

  assign s1_direct = !entry.wait_drain && (!entry.needs_slot || miss_slot_free_i) &&
      (!s1_fence || entry.bank_part);
  assign s1_enqueue = s1_load_alloc || ((s1_atomic || s1_fence_alloc) && s1_direct);
  assign s1_write_ahead = (s1_load_alloc || (s1_atomic && s1_direct)) && wcb_s1_open_hit_i;

  // A reserved-lane write acknowledged this cycle no longer blocks anything
  assign s1_reserved_live = wcb_s1_reserved_hit_i &&
      !(ack_i && (ack_idx_i == wcb_s1_reserved_idx_i));

  assign alloc_o = s1_load_alloc || s1_atomic || s1_fence_alloc;
  assign alloc_entry_o = entry;
  assign alloc_out_o = s1_enqueue;
  assign join_o = s1_join;

  // Values for a new entry, given whether or not stage 1 allocates, so that
  // they do not wait for the hit and the join. Only an atomic or a fence
  // that goes out at once holds a slot, and only a load or such an atomic
  // waits for a reserved-lane write.
  assign alloc_no_install_o = s1_load && miss_joinable_i;
  assign alloc_slot_o = (s1_atomic || s1_fence_alloc) && s1_direct && entry.needs_slot;
  assign miss_alloc_hazard_o = (s1_load || (s1_atomic && s1_direct)) && s1_reserved_live;

  // Side queueing
  logic        side_miss;
  logic        side_fence_banks;
  logic        side_atomic;
  logic        side_wcb;
  logic        side_wcb_reserved;
  logic        side_reserved_live;
  logic        side_normal_live;
  logic        side_wcb_wait;
  // Only the bank bits of the side line are read, to pick the queue
  /* verilator lint_off UNUSEDSIGNAL */
  line_t       side_line;
  /* verilator lint_on UNUSEDSIGNAL */

  assign side_miss = !s1_enqueue && miss_pick_valid_i;
  assign side_fence_banks = side_miss && miss_pick_banks_i;
  assign side_atomic = side_miss && (miss_pick_kind_i != MISS_FENCE) && !miss_pick_banks_i;
  assign side_line = miss_pick_valid_i ? miss_pick_line_i :
      (wcb_pick_rest_i ? wcb_pick_rest_line_i : wcb_pick_all_line_i);

  // The WCB looks up the miss table's picked line and the miss table the
  // WCB's picked line, and the WCB's own picked line is looked up here, so
  // that no lookup waits for the choice between the two picks. Only the
  // WCB line needs the normal-lane check. Both WCB candidates are looked up
  // and the WCB's registered close chooses after the compares.
  logic [WcbEntries-1:0] all_reserved_vec;
  logic [WcbEntries-1:0] all_normal_vec;
  logic [WcbEntries-1:0] rest_reserved_vec;
  logic [WcbEntries-1:0] rest_normal_vec;
  logic [WcbIdxW-1:0]    all_reserved_idx;
  logic [WcbIdxW-1:0]    rest_reserved_idx;
  logic                  all_reserved_live;
  logic                  rest_reserved_live;
  logic [WcbIdxW-1:0]    pick_reserved_idx;
  logic                  pick_reserved_live;
  logic                  pick_normal_hit;

  always_comb begin
    for (int unsigned i = 0; i < WcbEntries; i++) begin
      all_reserved_vec[i] = ((wcb_state_i[i] == WCB_QUEUED_R) || (wcb_state_i[i] == WCB_SENT_R)) &&
          (wcb_line_i[i] == wcb_pick_all_line_i);
      all_normal_vec[i] = ((wcb_state_i[i] == WCB_QUEUED_N) || (wcb_state_i[i] == WCB_SENT_N)) &&
          (wcb_line_i[i] == wcb_pick_all_line_i);
      rest_reserved_vec[i] = ((wcb_state_i[i] == WCB_QUEUED_R) || (wcb_state_i[i] == WCB_SENT_R)) &&
          (wcb_line_i[i] == wcb_pick_rest_line_i);
      rest_normal_vec[i] = ((wcb_state_i[i] == WCB_QUEUED_N) || (wcb_state_i[i] == WCB_SENT_N)) &&
          (wcb_line_i[i] == wcb_pick_rest_line_i);
    end
  end

  assign all_reserved_idx = WcbIdxW'(lowest_set(32'(all_reserved_vec)));
  assign rest_reserved_idx = WcbIdxW'(lowest_set(32'(rest_reserved_vec)));
  assign all_reserved_live = (all_reserved_vec != '0) && !(ack_i && (ack_idx_i == all_reserved_idx));
  assign rest_reserved_live = (rest_reserved_vec != '0) && !(ack_i && (ack_idx_i == rest_reserved_idx));
  assign pick_reserved_idx = wcb_pick_rest_i ? rest_reserved_idx : all_reserved_idx;
  assign pick_reserved_live = wcb_pick_rest_i ? rest_reserved_live : all_reserved_live;
  assign pick_normal_hit = wcb_pick_rest_i ? (rest_normal_vec != '0) : (all_normal_vec != '0);
  assign side_reserved_live = wcb_side_reserved_hit_i &&
      !(ack_i && (ack_idx_i == wcb_side_reserved_idx_i));
  assign side_normal_live = miss_side_normal_hit_i || pick_normal_hit;

  // Every line the WCB gives up, aged and high-water lines too, takes the
  // reserved lane unless its line has normal-lane traffic out. On the normal
  // lane it could queue behind loads that a full bank keeps refusing, and a
  // drain that snapshots it would wait for those loads. A line whose older
  // write is still on the reserved lane waits for that acknowledgment,
  // because a later load of the line tracks only one reserved write.
  assign side_wcb_wait = pick_reserved_live && !side_normal_live;
  assign side_wcb = !s1_enqueue && !miss_pick_valid_i && wcb_pick_valid_i && !side_wcb_wait;
  assign side_wcb_reserved = !side_normal_live;

  assign pick_take_o = side_miss;
  assign pick_done_o = side_miss && (miss_pick_kind_i == MISS_FENCE) && !miss_pick_banks_i;
  assign wcb_close_drain_o = side_wcb && (wcb_snap_i[wcb_pick_idx_i] || side_wcb_reserved);
  assign miss_pick_hazard_o = (miss_pick_kind_i != MISS_FENCE) && !miss_pick_banks_i &&
      side_reserved_live;

  // Queue pushes, WCB closes and hazards
  always_comb begin
    normal_push_o = '0;
    normal_desc_o = '0;
    drain_push_o = 1'b0;
    drain_bank_o = '0;
    wcb_close_o = 1'b0;
    wcb_close_idx_o = '0;
    wcb_close_reserved_o = 1'b0;
    hazard_live_o = 1'b0;
    hazard_idx_o = '0;

    if (s1_enqueue) begin
      normal_desc_o.req_valid = 1'b1;
      normal_desc_o.miss_idx = miss_alloc_idx_i;
      if (s1_fence) begin
        normal_push_o = '1;
      end else begin
        normal_push_o[line_bank(s1_line[BankW-1:0])] = 1'b1;
        normal_desc_o.write_valid = s1_write_ahead;
        normal_desc_o.wcb_idx = wcb_s1_open_idx_i;
        wcb_close_o = s1_write_ahead;
        wcb_close_idx_o = wcb_s1_open_idx_i;
        hazard_live_o = s1_reserved_live;
        hazard_idx_o = wcb_s1_reserved_idx_i;
      end
    end else if (side_fence_banks) begin
      normal_push_o = '1;
      normal_desc_o.req_valid = 1'b1;
      normal_desc_o.miss_idx = miss_pick_idx_i;
    end else if (side_atomic) begin
      normal_push_o[line_bank(side_line[BankW-1:0])] = 1'b1;
      normal_desc_o.req_valid = 1'b1;
      normal_desc_o.miss_idx = miss_pick_idx_i;
      normal_desc_o.write_valid = wcb_side_open_hit_i;
      normal_desc_o.wcb_idx = wcb_side_open_idx_i;
      wcb_close_o = wcb_side_open_hit_i;
      wcb_close_idx_o = wcb_side_open_idx_i;
      hazard_live_o = side_reserved_live;
      hazard_idx_o = wcb_side_reserved_idx_i;
    end else if (side_wcb) begin
      wcb_close_o = 1'b1;
      wcb_close_idx_o = wcb_pick_idx_i;
      wcb_close_reserved_o = side_wcb_reserved;
      if (side_wcb_reserved) begin
        drain_push_o = 1'b1;
        drain_bank_o = line_bank(side_line[BankW-1:0]);
      end else begin
        normal_push_o[line_bank(side_line[BankW-1:0])] = 1'b1;
        normal_desc_o.write_valid = 1'b1;
        normal_desc_o.wcb_idx = wcb_pick_idx_i;
        hazard_live_o = pick_reserved_live;
        hazard_idx_o = pick_reserved_idx;
      end
    end
  end

`ifndef SYNTHESIS
  waiting_not_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) miss_pick_valid_i |-> (miss_pick_kind_i != MISS_READ));
  write_ahead_open_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_write_ahead |-> !(wcb_s1_reserved_hit_i && (wcb_s1_reserved_idx_i == wcb_s1_open_idx_i)));
`endif

endmodule
