// L1 pipeline front end: the CU request buffer, stage 0 and the stage-1 registers
// Each cycle we pick one operation for the pipeline: a waiter replay of the
// fill being installed, a read or atomic response, a finished miss entry,
// or the CU request. The pick reads the tags for stage 1. A store holds the
// data RAM in stage 2, so the slot behind it stays empty.
module rz_l1_front
  import rz_pkg::*;
  import rz_l1_pkg::*;
#(
    parameter type cu_req_t = rz_cu_req_t
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,

    // CU requests
    input  logic                   cu_req_valid_i,
    output logic                   cu_req_ready_o,
    input  cu_req_t                cu_req_i,
    output logic                   store_wait_o,

    // Registered read and atomic responses, and the miss index of the
    // response arriving now
    input  logic                   rsp_data_i,
    input  logic                   rsp_atomic_i,
    input  logic [MissIdxW-1:0]    rsp_miss_idx_i,
    input  logic [MissIdxW-1:0]    xrsp_miss_idx_i,
    input  logic                   rsp_err_i,
    input  logic                   rsp_inval_i,
    input  logic [LineW-1:0]       rsp_line_i,

    // Fill buffer
    input  logic                   fill_valid_i,
    input  fill_rec_t              fill_head_i,
    output logic                   fill_push_o,
    output logic [SetW-1:0]        fill_push_set_o,
    output logic                   fill_pop_o,

    // Miss table and WCB
    input  miss_entry_t            miss_entry_i      [MissEntries],
    input  logic [MissEntries-1:0] miss_err_i,
    input  logic [MissCountW-1:0]  miss_free_count_i,
    input  logic                   wcb_free_i,
    input  logic                   replay_found_i,
    input  logic [TagW-1:0]        replay_tag_i,
    output logic                   replay_take_o,
    output logic [MissIdxW-1:0]    replay_idx_o,
    output logic                   fill_done_o,
    input  logic                   done_valid_i,
    input  logic [MissIdxW-1:0]    done_idx_i,
    output logic                   retire_o,
    output logic [MissIdxW-1:0]    retire_idx_o,

    // Tag read, and the fill's set and its victim a cycle later
    output logic                   tag_read_o,
    output logic [SetW-1:0]        tag_read_set_o,
    output logic [SetW-1:0]        fill_set_o,
    input  logic [WayW-1:0]        fill_way_i,

    // Stage 1, and the line stage 1 will hold in the next cycle
    output logic                   s1_valid_o,
    output stage_t                 s1_o,
    output logic [LineW-1:0]       s1_data_o,
    output line_t                  s1_next_line_o
);

  logic   s1_valid_q;
  stage_t s1_q;
  logic   store_wait_q;

  // Fill engine: the fill being replayed to its waiters
  logic                current_valid_q;
  logic [MissIdxW-1:0] current_idx_q;
  logic [SetW-1:0]     current_set_q;
  logic [WayW-1:0]     current_way_q;
  logic                current_err_q;

  // CU request buffer
  // The ready is a flop. While it is high we take the offered request,
  // straight into stage 0 when the buffer is empty and the CU slot is
  // free, and into the two-entry buffer otherwise. The ready falls for the
  // next cycle when the buffer could then be full, counting a request in
  // every cycle the ready is high, so it never depends on the valid.
  // The offered request is written into the slot behind the held ones
  // whenever it is taken, and counts as held only if stage 0 did not take
  // it. Its write enable thus never waits for the slot pick. The ready
  // keeps that slot free.
  logic [1:0]    held_count_q;
  cu_req_t [1:0] held_q;
  logic          held_read_q;
  logic          held_write_q;
  logic          ready_q;
  logic          cu_take;
  logic          cu_valid;
  cu_req_t       cu_head;
  logic          cu_fire;
  logic          held_pop;
  logic          held_push;
  logic [1:0]    held_bound;

  assign cu_take = cu_req_valid_i && ready_q;
  assign cu_valid = (held_count_q != '0) || cu_take;
  assign cu_head = (held_count_q != '0) ? held_q[held_read_q] : cu_req_i;
  assign held_pop = cu_fire && (held_count_q != '0);
  assign held_push = cu_take && !(cu_fire && (held_count_q == '0));
  assign held_bound = held_count_q + 2'(ready_q) - 2'(held_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      held_count_q <= '0;
      held_read_q  <= 1'b0;
      held_write_q <= 1'b0;
    end else begin
      ready_q      <= (held_bound < 2'd2);
      held_count_q <= held_count_q + 2'(held_push) - 2'(held_pop);
      if (held_pop) held_read_q <= !held_read_q;
      if (held_push) held_write_q <= !held_write_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (cu_take && (held_write_q == 1'(slot))) held_q[slot] <= cu_req_i;
    end
  end

  assign cu_req_ready_o = ready_q;

  // Slot pick
  // Fill work goes first, then finished entries, then the CU. Every choice
  // but the CU's own depends on flops only. A registered response takes a
  // free slot at once and waits in the fill buffer otherwise.
  logic      s1_is_store;
  logic      s1_install;
  logic      engine_replay;
  logic      engine_finish;
  logic      front_free;
  logic      rsp_held;
  logic      rsp_item;
  logic      item_waiting;
  logic      bypass_item;
  logic      select_replay;
  logic      select_item;
  logic      select_done;
  logic      cu_slot;
  fill_rec_t item;
  line_t     item_line;
  logic [SetW-1:0] rsp_set;
  logic      item_install;

  assign s1_is_store = s1_valid_q && (s1_q.op == OP_STORE);
  assign s1_install = s1_valid_q && (s1_q.op == OP_INSTALL);
  assign engine_replay = current_valid_q && replay_found_i;
  assign engine_finish = current_valid_q && !replay_found_i;
  assign front_free = !s1_is_store && !engine_replay;
  assign rsp_item = rsp_data_i && !rsp_held;
  assign item_waiting = fill_valid_i || rsp_item;
  assign select_replay = !s1_is_store && engine_replay;
  assign select_item = front_free && item_waiting;
  assign select_done = front_free && !item_waiting && done_valid_i;
  assign cu_slot = front_free && !item_waiting && !done_valid_i;
  assign bypass_item = select_item && !fill_valid_i;

  always_comb begin
    if (fill_valid_i) begin
      item = fill_head_i;
    end else begin
      item.atomic = rsp_atomic_i;
      item.miss_idx = rsp_miss_idx_i;
      item.set = rsp_set;
      item.err = rsp_err_i;
      item.inval = rsp_inval_i;
    end
  end

  // The fill buffer head brings its set from the push, so only the
  // response looks its set up, and the select comes last on the way to the
  // tag read address. The whole line is needed in stage 1 only.
  // The response's set and hold flag are looked up through a copy of its
  // miss index of our own, because the shared response register fans out to
  // most of the L1 and its buffer tree is long.
  logic [MissIdxW-1:0] rsp_lookup_idx_q;
  line_t               head_line;
  line_t               rsp_line;

  always_ff @(posedge clk_i) begin
    rsp_lookup_idx_q <= xrsp_miss_idx_i;
  end

  assign rsp_set = miss_entry_i[rsp_lookup_idx_q].addr[OffsetW+:SetW];

  // A system acquire's response stays in its miss entry until the banks
  // have answered its fences, so it never reaches the pipeline.
  assign rsp_held = rsp_atomic_i && miss_entry_i[rsp_lookup_idx_q].acquire_fence;

  assign head_line = miss_entry_i[fill_head_i.miss_idx].addr[AddrW-1:OffsetW];
  assign rsp_line = miss_entry_i[rsp_miss_idx_i].addr[AddrW-1:OffsetW];
  assign item_line = fill_valid_i ? head_line : rsp_line;
  assign item_install = select_item && !item.atomic;

  // CU admission
  logic s1_may_alloc;
  logic miss_room;
  logic cu_room;

  assign s1_may_alloc = s1_valid_q && ((s1_q.op == OP_LOAD) || (s1_q.op == OP_ATOMIC) ||
      ((s1_q.op == OP_FENCE) && (s1_q.order != RZ_ORD_RELAXED)));
  assign miss_room = (miss_free_count_i > MissCountW'(s1_may_alloc));

  always_comb begin
    unique case (cu_head.op)
      RZ_OP_STORE: cu_room = wcb_free_i;
      RZ_OP_FENCE: cu_room = (cu_head.order == RZ_ORD_RELAXED) || miss_room;
      default:     cu_room = miss_room;
    endcase
  end

  assign cu_fire = cu_valid && cu_slot && cu_room;

  // Tag ports
  // An atomic response looks its line up again, because a fill fetched
  // before the atomic was performed may have been installed meanwhile.
  // A fill's victim is chosen and its tag written in stage 1, so the CU
  // request never reaches either.
  assign tag_read_o = (cu_fire && (cu_head.op != RZ_OP_FENCE)) || (select_item && item.atomic);
  assign tag_read_set_o = item_waiting ? item.set : cu_head.addr[OffsetW+:SetW];
  assign fill_set_o = item.set;

  // Fill buffer and miss table events
  assign fill_push_o = rsp_item && !bypass_item;
  assign fill_push_set_o = rsp_set;
  assign fill_pop_o = select_item && fill_valid_i;
  assign replay_take_o = select_replay;
  assign replay_idx_o = current_idx_q;
  assign fill_done_o = engine_finish;
  assign retire_o = (select_item && item.atomic) || select_done;
  assign retire_idx_o = select_done ? done_idx_i : item.miss_idx;

  // The stage-1 line fans out to every tag, miss entry and WCB entry
  // compare, so the array, the miss table and the WCB each keep a copy of
  // it in a register of their own, loaded from this value.
  always_comb begin
    s1_next_line_o = s1_q.addr[AddrW-1:OffsetW];
    if (select_replay) s1_next_line_o = LineAddrW'(current_set_q);
    else if (select_item) s1_next_line_o = item_line;
    else if (!select_done && cu_valid) s1_next_line_o = cu_head.addr[AddrW-1:OffsetW];
  end

  // Stage-1 registers and the fill engine
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_wait_q    <= 1'b0;
      s1_valid_q      <= 1'b0;
      s1_q            <= '0;
      current_valid_q <= 1'b0;
      current_idx_q   <= '0;
      current_set_q   <= '0;
      current_way_q   <= '0;
      current_err_q   <= 1'b0;
    end else begin
      store_wait_q <= cu_valid && (cu_head.op == RZ_OP_STORE) && !wcb_free_i;
      s1_valid_q <= cu_fire || select_replay || select_item || select_done;
      s1_q.err <= 1'b0;
      s1_q.flash <= 1'b0;
      s1_q.from_fill <= 1'b0;
      s1_q.word <= 1'b0;

      if (select_replay) begin
        s1_q.op   <= OP_REPLAY;
        s1_q.addr <= AddrW'({current_set_q, OffsetW'(0)});
        s1_q.way  <= s1_install ? fill_way_i : current_way_q;
        s1_q.tag  <= replay_tag_i;
        s1_q.err  <= current_err_q;
      end else if (select_item) begin
        s1_q.op        <= item.atomic ? OP_RESPOND : OP_INSTALL;
        s1_q.addr      <= {item_line, OffsetW'(0)};
        s1_q.tag       <= miss_entry_i[item.miss_idx].tag;
        s1_q.err       <= item.err;
        s1_q.flash     <= item.atomic && has_acquire(miss_entry_i[item.miss_idx].order) &&
            (item.inval || (miss_entry_i[item.miss_idx].scope != RZ_SCOPE_WG));
        s1_q.from_fill <= fill_valid_i;
        s1_q.word      <= item.atomic;
        s1_q.miss      <= item.miss_idx;
      end else if (select_done) begin
        s1_q.op    <= OP_RESPOND;
        s1_q.tag   <= miss_entry_i[done_idx_i].tag;
        s1_q.err   <= miss_err_i[done_idx_i];
        s1_q.flash <= has_acquire(miss_entry_i[done_idx_i].order);
      end else if (cu_valid) begin
        unique case (cu_head.op)
          RZ_OP_LOAD:   s1_q.op <= OP_LOAD;
          RZ_OP_STORE:  s1_q.op <= OP_STORE;
          RZ_OP_ATOMIC: s1_q.op <= OP_ATOMIC;
          default:      s1_q.op <= OP_FENCE;
        endcase
        s1_q.addr    <= cu_head.addr;
        s1_q.mask    <= cu_head.mask;
        s1_q.amo     <= cu_head.amo;
        s1_q.size64  <= cu_head.size64;
        s1_q.operand <= cu_head.operand;
        s1_q.compare <= cu_head.compare;
        s1_q.order   <= cu_head.order;
        s1_q.scope   <= cu_head.scope;
        s1_q.tag     <= cu_head.tag;
      end

      if (item_install) begin
        current_valid_q <= 1'b1;
        current_idx_q   <= item.miss_idx;
        current_set_q   <= item.set;
        current_err_q   <= item.err;
      end else if (engine_finish) begin
        current_valid_q <= 1'b0;
      end

      // The victim is known in the install's stage 1, the cycle in which a
      // first replay may already read it
      if (s1_install) current_way_q <= fill_way_i;
    end
  end

  // Line data: store data, a bypassed response, a held old value, or zero
  logic [LineW-1:0] s1_data_q;

  always_ff @(posedge clk_i) begin
    if (select_item) s1_data_q <= rsp_line_i;
    else if (select_done) s1_data_q <= (miss_entry_i[done_idx_i].kind == MISS_ATOMIC) ?
        LineW'(miss_entry_i[done_idx_i].operand) : '0;
    else if (cu_valid) s1_data_q <= cu_head.data;
  end

  assign s1_valid_o = s1_valid_q;
  assign s1_o = s1_q;
  assign s1_data_o = s1_data_q;
  assign store_wait_o = store_wait_q;

`ifndef SYNTHESIS
  one_select_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $onehot0({cu_fire, select_replay, select_item, select_done}));
  cu_request_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cu_req_valid_i && !cu_req_ready_o |=> cu_req_valid_i);
  held_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_push |-> (held_count_q < 2'd2) || held_pop);
  held_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_count_q <= 2'd2);
  held_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cu_take && (held_count_q != '0) |-> held_push);
  held_slot_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_q |-> (held_count_q < 2'd2));
  tag_set_cu_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cu_fire && (cu_head.op != RZ_OP_FENCE) |-> tag_read_set_o == cu_head.addr[OffsetW+:SetW]);
  tag_set_item_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      select_item && item.atomic |-> tag_read_set_o == item_line[SetW-1:0]);
  item_set_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) select_item |-> item.set == item_line[SetW-1:0]);
  rsp_lookup_copy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_lookup_idx_q == rsp_miss_idx_i);
  ready_low_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !cu_req_ready_o);
`endif

endmodule
