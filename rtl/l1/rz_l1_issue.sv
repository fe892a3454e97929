// L1 request issue: per-bank queues, credit counters and the network send
// Every bank has a normal queue, kept in order, and a drain queue for
// snapshot lines that may take the reserved lane. Each cycle one bank with a
// credit for its head is picked round-robin into the pick register, which
// takes the credit, and the flit is read from the WCB or the miss table into
// the output register in the next cycle. When the pick is a fence copy, every
// other bank whose normal head is a copy of the same fence and can send joins
// it, so that flit goes to several banks.
module rz_l1_issue
  import rz_pkg::*;
  import rz_l1_pkg::*;
#(
    parameter int unsigned NumBanks = 8,
    parameter int unsigned XbarDepth = 1,
    parameter int unsigned ReservedDepth = 2,
    parameter type xreq_t = rz_xreq_t,
    localparam int unsigned BankW = (NumBanks > 1) ? $clog2(NumBanks) : 1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,

    // Queue pushes
    input  logic [NumBanks-1:0]    normal_push_i,
    input  issue_desc_t            normal_desc_i,
    input  logic                   drain_push_i,
    input  logic [BankW-1:0]       drain_bank_i,
    input  logic [WcbIdxW-1:0]     drain_idx_i,

    // Drain-done requests and normal-lane state
    input  logic [NumBanks-1:0]    done_pending_i,
    output logic [NumBanks-1:0]    done_sent_o,
    input  logic [NumBanks-1:0]    busy_i,

    // Entry views
    input  line_t                  wcb_line_i    [WcbEntries],
    input  logic [LineBytes-1:0]   wcb_mask_i    [WcbEntries],
    input  logic [LineW-1:0]       wcb_data_i    [WcbEntries],
    input  logic [WcbEntries-1:0]  wcb_drain_i,
    input  logic [WcbEntries-1:0]  wcb_hazard_i,
    input  miss_entry_t            miss_entry_i  [MissEntries],
    input  logic [MissEntries-1:0] miss_hazard_i,
    input  logic [MissEntries-1:0] miss_bank_fence_i,

    // Send events
    output logic                   wcb_send_o,
    output logic [WcbIdxW-1:0]     wcb_send_idx_o,
    output logic                   wcb_send_reserved_o,
    output logic                   miss_send_o,
    output logic [MissIdxW-1:0]    miss_send_idx_o,

    // Request network
    output logic                   xreq_valid_o,
    output xreq_t                  xreq_o,
    output logic [NumBanks-1:0]    xreq_banks_o,
    output rz_lane_e               xreq_lane_o,
    input  logic [NumBanks-1:0]    xreq_credit_normal_i,
    input  logic [NumBanks-1:0]    xreq_credit_reserved_i
);

  localparam int unsigned NormalCountW = $clog2(XbarDepth + 1);
  localparam int unsigned ReservedCountW = $clog2(ReservedDepth + 1);

  issue_desc_t           normal_head   [NumBanks];
  logic [NumBanks-1:0]   normal_valid;
  logic [NumBanks-1:0]   normal_ready;
  logic [NumBanks-1:0]   normal_pop;
  logic [WcbIdxW-1:0]    drain_head    [NumBanks];
  logic [NumBanks-1:0]   drain_valid;
  logic [NumBanks-1:0]   drain_ready;
  logic [NumBanks-1:0]   drain_pop;
  logic [NumBanks-1:0]   write_done_q;

  // Bank queues. The head of each queue sits in a register of its own, so
  // the bank pick starts at flops and not behind a FIFO read mux. The FIFO
  // holds what queues behind the head.
  // A push from stage 1 lands in a staging register and joins its queue in
  // the next cycle, so the late queueing decision enables no more than the
  // staging register. The staged descriptor already counts as the tail of
  // its queue, and as the head of an empty one, so the pick sees exactly
  // the queue it would have seen had the push gone straight in.
  logic [NumBanks-1:0] stage_normal_q;
  issue_desc_t         stage_desc_q;
  logic                stage_drain_q;
  logic [BankW-1:0]    stage_drain_bank_q;
  logic [WcbIdxW-1:0]  stage_drain_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_normal_q     <= '0;
      stage_desc_q       <= '0;
      stage_drain_q      <= 1'b0;
      stage_drain_bank_q <= '0;
      stage_drain_idx_q  <= '0;
    end else begin
      stage_normal_q     <= normal_push_i;
      stage_desc_q       <= normal_desc_i;
      stage_drain_q      <= drain_push_i;
      stage_drain_bank_q <= drain_bank_i;
      stage_drain_idx_q  <= drain_idx_i;
    end
  end

  // Head lookups
  // The staged descriptor is the same for every bank, so its lookups are
  // made once, and each bank chooses between them and its own head
  // register's lookups last. That keeps the head-valid select out of the
  // 32-way lookups.
  function automatic rz_order_e fence_order_of(miss_kind_e kind, rz_order_e order,
                                               logic release_fence);
    if (kind == MISS_FENCE) return order;
    if (release_fence) return RZ_ORD_RELEASE;
    return RZ_ORD_ACQUIRE;
  endfunction

  logic                stage_wcb_hazard;
  logic                stage_miss_hazard;
  logic                stage_fence;
  rz_order_e           stage_fence_order;
  logic [NumBanks-1:0] queue_head_valid;
  logic [NumBanks-1:0] queue_wcb_hazard;
  logic [NumBanks-1:0] queue_miss_hazard;
  logic [NumBanks-1:0] queue_fence;
  rz_order_e           queue_fence_order[NumBanks];

  assign stage_wcb_hazard = wcb_hazard_i[stage_desc_q.wcb_idx];
  assign stage_miss_hazard = miss_hazard_i[stage_desc_q.miss_idx];
  assign stage_fence = miss_bank_fence_i[stage_desc_q.miss_idx];
  assign stage_fence_order = fence_order_of(miss_entry_i[stage_desc_q.miss_idx].kind,
      miss_entry_i[stage_desc_q.miss_idx].order, miss_entry_i[stage_desc_q.miss_idx].release_fence);

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_queue
    logic                        normal_staged;
    logic                        normal_load;
    logic                        normal_rest_push;
    logic                        normal_rest_valid;
    issue_desc_t                 normal_rest_head;
    logic                        normal_head_valid_q;
    issue_desc_t                 normal_head_q;
    logic                        drain_staged;
    logic                        drain_load;
    logic                        drain_rest_push;
    logic                        drain_rest_valid;
    logic        [  WcbIdxW-1:0] drain_rest_head;
    logic                        drain_head_valid_q;
    logic        [  WcbIdxW-1:0] drain_head_q;

    assign normal_staged = stage_normal_q[bank];
    assign normal_load = !normal_head_valid_q || normal_pop[bank];
    assign normal_rest_push = normal_staged && normal_head_valid_q &&
        !(normal_pop[bank] && !normal_rest_valid);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        normal_head_valid_q <= 1'b0;
        normal_head_q       <= '0;
      end else if (!normal_head_valid_q) begin
        normal_head_valid_q <= normal_staged && !normal_pop[bank];
        normal_head_q       <= stage_desc_q;
      end else if (normal_pop[bank]) begin
        normal_head_valid_q <= normal_rest_valid || normal_staged;
        normal_head_q       <= normal_rest_valid ? normal_rest_head : stage_desc_q;
      end
    end

    // The staged descriptor is written behind the head before the pick is
    // known, so the bank grant only moves the queue's pointers.
    rz_l1_queue #(
        .data_t(issue_desc_t),
        .Depth (NormalQueueDepth - 1)
    ) u_normal (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .write_i     (normal_staged && normal_head_valid_q),
        .write_data_i(stage_desc_q),
        .push_i      (normal_rest_push),
        .push_ready_o(normal_ready[bank]),
        .pop_valid_o (normal_rest_valid),
        .pop_i       (normal_load),
        .pop_data_o  (normal_rest_head)
    );

    assign normal_valid[bank] = normal_head_valid_q || normal_staged;
    assign normal_head[bank]  = normal_head_valid_q ? normal_head_q : stage_desc_q;

    assign queue_head_valid[bank]  = normal_head_valid_q;
    assign queue_wcb_hazard[bank]  = wcb_hazard_i[normal_head_q.wcb_idx];
    assign queue_miss_hazard[bank] = miss_hazard_i[normal_head_q.miss_idx];
    assign queue_fence[bank]       = miss_bank_fence_i[normal_head_q.miss_idx];
    assign queue_fence_order[bank] = fence_order_of(miss_entry_i[normal_head_q.miss_idx].kind,
        miss_entry_i[normal_head_q.miss_idx].order, miss_entry_i[normal_head_q.miss_idx].release_fence);

    assign drain_staged = stage_drain_q && (stage_drain_bank_q == BankW'(bank));
    assign drain_load = !drain_head_valid_q || drain_pop[bank];
    assign drain_rest_push = drain_staged && drain_head_valid_q && !(drain_pop[bank] && !drain_rest_valid);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        drain_head_valid_q <= 1'b0;
        drain_head_q       <= '0;
      end else if (!drain_head_valid_q) begin
        drain_head_valid_q <= drain_staged && !drain_pop[bank];
        drain_head_q       <= stage_drain_idx_q;
      end else if (drain_pop[bank]) begin
        drain_head_valid_q <= drain_rest_valid || drain_staged;
        drain_head_q       <= drain_rest_valid ? drain_rest_head : stage_drain_idx_q;
      end
    end

    rz_l1_queue #(
        .data_t(logic [WcbIdxW-1:0]),
        .Depth (DrainQueueDepth - 1)
    ) u_drain (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .write_i     (drain_staged && drain_head_valid_q),
        .write_data_i(stage_drain_idx_q),
        .push_i      (drain_rest_push),
        .push_ready_o(drain_ready[bank]),
        .pop_valid_o (drain_rest_valid),
        .pop_i       (drain_load),
        .pop_data_o  (drain_rest_head)
    );

    assign drain_valid[bank] = drain_head_valid_q || drain_staged;
    assign drain_head[bank]  = drain_head_valid_q ? drain_head_q : stage_drain_idx_q;
  end

  // Credits
  // A returned credit is registered first and counts in the next cycle,
  // straight from its register, while it is added to the counter.
  logic [NumBanks-1:0]       return_normal_q;
  logic [NumBanks-1:0]       return_reserved_q;
  logic [NormalCountW-1:0]   normal_count_q  [NumBanks];
  logic [ReservedCountW-1:0] reserved_count_q[NumBanks];
  logic [NumBanks-1:0]       credit_normal;
  logic [NumBanks-1:0]       credit_reserved;
  logic [NumBanks-1:0]       take_normal;
  logic [NumBanks-1:0]       take_reserved;

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      credit_normal[bank] = return_normal_q[bank] || (normal_count_q[bank] != '0);
      credit_reserved[bank] = return_reserved_q[bank] || (reserved_count_q[bank] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_normal_q   <= '0;
      return_reserved_q <= '0;
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        normal_count_q[bank]   <= NormalCountW'(XbarDepth);
        reserved_count_q[bank] <= ReservedCountW'(ReservedDepth);
      end
    end else begin
      return_normal_q   <= xreq_credit_normal_i;
      return_reserved_q <= xreq_credit_reserved_i;
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        normal_count_q[bank] <= normal_count_q[bank] + NormalCountW'(return_normal_q[bank]) -
            NormalCountW'(take_normal[bank]);
        reserved_count_q[bank] <= reserved_count_q[bank] + ReservedCountW'(return_reserved_q[bank]) -
            ReservedCountW'(take_reserved[bank]);
      end
    end
  end

  // Per-bank candidates
  // The fence step of each head is read before the bank pick, so the pick
  // only selects among eight small values.
  logic [NumBanks-1:0] head_write;
  logic [NumBanks-1:0] head_blocked;
  logic [NumBanks-1:0] head_fence;
  logic [NumBanks-1:0] head_copy;
  rz_order_e           head_fence_order[NumBanks];
  logic [NumBanks-1:0] send_done;
  logic [NumBanks-1:0] send_drain_reserved;
  logic [NumBanks-1:0] send_normal;
  logic [NumBanks-1:0] send_drain_normal;
  logic [NumBanks-1:0] bank_request;

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      head_write[bank] = normal_head[bank].write_valid && !write_done_q[bank];
      if (queue_head_valid[bank]) begin
        head_blocked[bank] = head_write[bank] ? queue_wcb_hazard[bank] : queue_miss_hazard[bank];
        head_fence[bank] = queue_fence[bank];
        head_fence_order[bank] = queue_fence_order[bank];
      end else begin
        head_blocked[bank] = head_write[bank] ? stage_wcb_hazard : stage_miss_hazard;
        head_fence[bank] = stage_fence;
        head_fence_order[bank] = stage_fence_order;
      end
      head_copy[bank] = normal_head[bank].req_valid && !head_write[bank] && head_fence[bank];
      send_done[bank] = credit_reserved[bank] && done_pending_i[bank];
      send_drain_reserved[bank] = credit_reserved[bank] && !done_pending_i[bank] &&
          drain_valid[bank];
      send_normal[bank] = !send_done[bank] && !send_drain_reserved[bank] &&
          credit_normal[bank] && normal_valid[bank] && !head_blocked[bank];
      // A drain line takes the normal lane only when nothing but drain traffic is
      // outstanding on the normal lane to its bank
      send_drain_normal[bank] = !send_done[bank] && !send_drain_reserved[bank] &&
          credit_normal[bank] && !normal_valid[bank] && !busy_i[bank] && drain_valid[bank];
      bank_request[bank] = send_done[bank] || send_drain_reserved[bank] || send_normal[bank] ||
          send_drain_normal[bank];
    end
  end

  // Bank pick
  logic [NumBanks-1:0] bank_grant;
  logic [BankW-1:0]    winner;
  logic                winner_valid;

  rz_rr_arb #(
      .N(NumBanks)
  ) u_bank_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (bank_request),
      .advance_i    (1'b1),
      .grant_o      (bank_grant),
      .grant_idx_o  (winner),
      .grant_valid_o(winner_valid)
  );

  // Winner's descriptor
  // A system atomic in a fence step sends a release fence before it is
  // performed and an acquire fence after its response.
  logic                win_fence;
  logic                win_write;
  logic                win_reserved;
  logic [WcbIdxW-1:0]  win_wcb;
  logic [MissIdxW-1:0] win_miss;
  rz_order_e           win_fence_order;

  assign win_reserved = send_done[winner] || send_drain_reserved[winner];
  assign win_write = send_drain_reserved[winner] || send_drain_normal[winner] ||
      (send_normal[winner] && head_write[winner]);
  assign win_wcb = (send_drain_reserved[winner] || send_drain_normal[winner]) ?
      drain_head[winner] : normal_head[winner].wcb_idx;
  assign win_miss = normal_head[winner].miss_idx;
  assign win_fence = head_fence[winner];
  assign win_fence_order = head_fence_order[winner];

  // Fence groups
  // Copies of one fence that can all send leave as one flit. Each row holds
  // the banks that would join if that row's bank won, worked out in parallel
  // with the arbiter, so only an AND-OR with the grant follows it.
  logic [NumBanks-1:0] copy_send;
  logic [NumBanks-1:0] group_row[NumBanks];
  logic [NumBanks-1:0] join_bank;
  logic [NumBanks-1:0] pick_banks;

  assign copy_send = send_normal & head_copy;

  always_comb begin
    for (int unsigned row = 0; row < NumBanks; row++) begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        group_row[row][bank] = (row != bank) && copy_send[row] && copy_send[bank] &&
            (normal_head[row].miss_idx == normal_head[bank].miss_idx);
      end
    end
  end

  always_comb begin
    join_bank = '0;
    for (int unsigned row = 0; row < NumBanks; row++) begin
      join_bank = join_bank | ({NumBanks{bank_grant[row]}} & group_row[row]);
    end
  end

  assign pick_banks = bank_grant | join_bank;

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      take_normal[bank] = (bank_grant[bank] && (send_normal[bank] || send_drain_normal[bank])) ||
          join_bank[bank];
      take_reserved[bank] = bank_grant[bank] && (send_done[bank] || send_drain_reserved[bank]);
    end
  end

  // Pick register
  // The flit is read from the WCB and the miss table one cycle after the
  // pick. That is safe because a picked WCB line is closed and waits for
  // its ack, and the miss fields read there (kind, address, operands,
  // order, scope) do not change while the request is on its way. The fence
  // step and its order can change, so they are taken at the pick.
  logic                pick_valid_q;
  logic [NumBanks-1:0] pick_bank_q;
  rz_lane_e            pick_lane_q;
  logic                pick_done_q;
  logic                pick_write_q;
  logic                pick_fence_q;
  rz_order_e           pick_fence_order_q;
  logic [WcbIdxW-1:0]  pick_wcb_q;
  logic [MissIdxW-1:0] pick_miss_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q       <= 1'b0;
      pick_bank_q        <= '0;
      pick_lane_q        <= RZ_LANE_NORMAL;
      pick_done_q        <= 1'b0;
      pick_write_q       <= 1'b0;
      pick_fence_q       <= 1'b0;
      pick_fence_order_q <= RZ_ORD_RELAXED;
      pick_wcb_q         <= '0;
      pick_miss_q        <= '0;
    end else begin
      pick_valid_q <= winner_valid;
      if (winner_valid) begin
        pick_bank_q        <= pick_banks;
        pick_lane_q        <= win_reserved ? RZ_LANE_RESERVED : RZ_LANE_NORMAL;
        pick_done_q        <= send_done[winner];
        pick_write_q       <= win_write;
        pick_fence_q       <= win_fence;
        pick_fence_order_q <= win_fence_order;
        pick_wcb_q         <= win_wcb;
        pick_miss_q        <= win_miss;
      end
    end
  end

  // Flit
  logic [7:0] word_mask;
  xreq_t      flit;

  assign word_mask = miss_entry_i[pick_miss_q].size64 ? 8'hff : 8'h0f;

  always_comb begin
    flit = '0;
    if (pick_done_q) begin
      flit.kind = RZ_XREQ_DRAIN_DONE;
    end else if (pick_write_q) begin
      flit.kind = RZ_XREQ_WRITE;
      flit.id = TxnIdW'(pick_wcb_q);
      flit.addr = {wcb_line_i[pick_wcb_q], OffsetW'(0)};
      flit.mask = wcb_mask_i[pick_wcb_q];
      flit.data = wcb_data_i[pick_wcb_q];
      flit.drain = wcb_drain_i[pick_wcb_q];
    end else if (pick_fence_q) begin
      flit.kind = RZ_XREQ_FENCE;
      flit.id = TxnIdW'(pick_miss_q);
      flit.order = pick_fence_order_q;
      flit.scope = miss_entry_i[pick_miss_q].scope;
    end else begin
      flit.id = TxnIdW'(pick_miss_q);
      flit.order = miss_entry_i[pick_miss_q].order;
      flit.scope = miss_entry_i[pick_miss_q].scope;
      unique case (miss_entry_i[pick_miss_q].kind)
        MISS_ATOMIC: begin
          flit.kind = RZ_XREQ_ATOMIC;
          flit.addr = miss_entry_i[pick_miss_q].addr;
          flit.mask = LineBytes'(word_mask) << miss_entry_i[pick_miss_q].addr[OffsetW-1:0];
          flit.data[WordW-1:0] = miss_entry_i[pick_miss_q].operand;
          flit.data[2*WordW-1:WordW] = miss_entry_i[pick_miss_q].compare;
          flit.amo = miss_entry_i[pick_miss_q].amo;
          flit.size64 = miss_entry_i[pick_miss_q].size64;
        end
        MISS_FENCE: begin
          flit.kind = RZ_XREQ_FENCE;
        end
        default: begin
          flit.kind = RZ_XREQ_READ;
          flit.addr = {miss_entry_i[pick_miss_q].addr[AddrW-1:OffsetW], OffsetW'(0)};
          flit.mask = '1;
        end
      endcase
    end
  end

  // Output register
  logic                out_valid_q;
  logic [NumBanks-1:0] out_bank_q;
  rz_lane_e            out_lane_q;
  xreq_t               out_flit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_bank_q  <= '0;
      out_lane_q  <= RZ_LANE_NORMAL;
    end else begin
      out_valid_q <= pick_valid_q;
      if (pick_valid_q) begin
        out_bank_q <= pick_bank_q;
        out_lane_q <= pick_lane_q;
      end
    end
  end

  // The payload needs no reset, because the crossbar reads it only with the valid
  always_ff @(posedge clk_i) begin
    if (pick_valid_q) out_flit_q <= flit;
  end

  assign xreq_valid_o = out_valid_q;
  assign xreq_o = out_flit_q;
  assign xreq_banks_o = out_bank_q;
  assign xreq_lane_o = out_lane_q;

  // WCB send
  // A drain line sent on the normal lane becomes a normal-lane line at its
  // send, and stage 1 and the side queueing read that in the next cycle, so
  // this event must come with the pick. Each bank works out its write and
  // entry before the arbiter, and the one-hot grant selects them.
  logic [NumBanks-1:0] bank_write;
  logic [WcbIdxW-1:0]  bank_wcb[NumBanks];

  always_comb begin
    wcb_send_o = 1'b0;
    wcb_send_idx_o = '0;
    wcb_send_reserved_o = 1'b0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      bank_write[bank] = !send_done[bank] &&
          (send_drain_reserved[bank] || !normal_valid[bank] || head_write[bank]);
      bank_wcb[bank] = (send_drain_reserved[bank] || !normal_valid[bank]) ? drain_head[bank] :
          normal_head[bank].wcb_idx;
      wcb_send_o = wcb_send_o || (bank_grant[bank] && bank_write[bank]);
      wcb_send_idx_o = wcb_send_idx_o | ({WcbIdxW{bank_grant[bank]}} & bank_wcb[bank]);
      wcb_send_reserved_o = wcb_send_reserved_o ||
          (bank_grant[bank] && (send_done[bank] || send_drain_reserved[bank]));
    end
  end

  // Miss send
  // The miss table only records that the request is out, and no response
  // can reach it before the flit leaves, so the event is registered and
  // comes a cycle before the flit. It has its own index register, because
  // the pick's index already drives the flit's reads of the miss table.
  logic                miss_pick;
  logic                miss_send_q;
  logic [MissIdxW-1:0] miss_send_idx_q;

  assign miss_pick = winner_valid && send_normal[winner] && !head_write[winner] && !win_fence;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_send_q     <= 1'b0;
      miss_send_idx_q <= '0;
    end else begin
      miss_send_q <= miss_pick;
      if (miss_pick) miss_send_idx_q <= win_miss;
    end
  end

  assign miss_send_o = miss_send_q;
  assign miss_send_idx_o = miss_send_idx_q;

  // Pops
  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      normal_pop[bank] = (bank_grant[bank] && send_normal[bank] &&
          (!head_write[bank] || !normal_head[bank].req_valid)) || join_bank[bank];
      drain_pop[bank] = bank_grant[bank] && (send_drain_reserved[bank] || send_drain_normal[bank]);
      done_sent_o[bank] = bank_grant[bank] && send_done[bank];
    end
  end

  // A descriptor with a write and a request sends the write first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_done_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (normal_pop[bank]) write_done_q[bank] <= 1'b0;
        else if (bank_grant[bank] && send_normal[bank] && head_write[bank]) write_done_q[bank] <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_credit_assert
    normal_count_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(normal_count_q[bank]) <= XbarDepth);
    reserved_count_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(reserved_count_q[bank]) <= ReservedDepth);
    normal_return_room_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        return_normal_q[bank] |-> 32'(normal_count_q[bank]) < XbarDepth);
    reserved_return_room_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        return_reserved_q[bank] |-> 32'(reserved_count_q[bank]) < ReservedDepth);
    normal_take_credit_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) take_normal[bank] |-> credit_normal[bank]);
    reserved_take_credit_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) take_reserved[bank] |-> credit_reserved[bank]);
  end
  reserved_kinds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      xreq_valid_o && (xreq_lane_o == RZ_LANE_RESERVED) |->
      (xreq_o.kind == RZ_XREQ_DRAIN_DONE) || ((xreq_o.kind == RZ_XREQ_WRITE) && xreq_o.drain));

  wcb_send_winner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wcb_send_o == (winner_valid && win_write));
  wcb_send_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wcb_send_o |-> (wcb_send_idx_o == win_wcb) && (wcb_send_reserved_o == win_reserved));

  // The flit follows the miss send by a cycle
  miss_send_flit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      miss_send_o |=> xreq_valid_o && (xreq_lane_o == RZ_LANE_NORMAL) && $onehot(xreq_banks_o) &&
      (xreq_o.kind != RZ_XREQ_WRITE) && (xreq_o.kind != RZ_XREQ_DRAIN_DONE) &&
      (xreq_o.id == TxnIdW'($past(miss_send_idx_o))));

  drain_line_snapped_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      winner_valid && (send_drain_reserved[winner] || send_drain_normal[winner]) |->
      wcb_drain_i[drain_head[winner]]);
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_queue_assert
    normal_room_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_queue[bank].normal_rest_push |-> normal_ready[bank]);
    drain_room_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_queue[bank].drain_rest_push |-> drain_ready[bank]);
    normal_behind_head_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_queue[bank].normal_rest_valid |-> g_queue[bank].normal_head_valid_q);
    drain_behind_head_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_queue[bank].drain_rest_valid |-> g_queue[bank].drain_head_valid_q);
  end
  descriptor_nonempty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      normal_push_i != '0 |-> normal_desc_i.write_valid || normal_desc_i.req_valid);

  // Bank mask of a flit
  banks_nonempty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) xreq_valid_o |-> (xreq_banks_o != '0));
  banks_group_fence_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      xreq_valid_o && !$onehot(xreq_banks_o) |->
      (xreq_lane_o == RZ_LANE_NORMAL) && (xreq_o.kind == RZ_XREQ_FENCE));
  banks_credit_taken_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      xreq_valid_o |-> (xreq_banks_o == ((xreq_lane_o == RZ_LANE_NORMAL) ? $past(take_normal, 2) :
      $past(take_reserved, 2))));
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_group_assert
    join_same_fence_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        join_bank[bank] |-> winner_valid && copy_send[winner] && copy_send[bank] &&
        (normal_head[bank].miss_idx == win_miss));
    group_complete_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        winner_valid && copy_send[winner] && copy_send[bank] &&
        (normal_head[bank].miss_idx == win_miss) |-> pick_banks[bank]);
    join_takes_and_pops_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        join_bank[bank] |-> take_normal[bank] && normal_pop[bank] && !bank_grant[bank]);
  end
`endif

endmodule
