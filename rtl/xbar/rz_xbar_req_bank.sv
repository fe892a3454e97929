// Request side of one bank: a normal and a reserved FIFO per CU, feeding one
// offer register. Every CU's send comes straight from the L1's output
// register, with one select bit per CU that is the column's bit of that CU's
// bank mask. A fence sent to several banks is pushed here exactly as one sent
// to this bank alone. Reserved heads win over normal heads, and each class
// goes round-robin over the CUs. A head stays in its FIFO until the bank
// commits it, and its (CU, lane) is skipped while it is offered or in the
// bank. The commit pops the head, and its crosspoint sends the CU a credit
// pulse in the next cycle. Each pick is registered a cycle ahead. The
// buffers drop the cu field, and the reserved FIFO keeps only what a drain
// line or drain-done carries.
module rz_xbar_req_bank
  import rz_pkg::*;
#(
    parameter type xreq_t = rz_xreq_t,
    parameter int unsigned NumCu = 16,
    parameter int unsigned Depth = RzDefaultCfg.xbar_depth,
    localparam int unsigned CuW = (NumCu > 1) ? $clog2(NumCu) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Sends from the CUs
    input logic     [NumCu-1:0] push_valid_i,
    input logic     [NumCu-1:0] push_select_i,
    input rz_lane_e             push_lane_i  [NumCu],
    input xreq_t                push_flit_i  [NumCu],

    // Offer to the bank
    output logic     req_valid_o,
    input  logic     req_ready_i,
    output xreq_t    req_o,
    output rz_lane_e req_lane_o,

    // Outcome from the bank
    input logic                 done_valid_i,
    input logic     [CuIdW-1:0] done_cu_i,
    input rz_lane_e             done_lane_i,
    input logic                 done_retry_i,

    // Credit pulses, one per commit
    output logic [NumCu-1:0] credit_normal_o,
    output logic [NumCu-1:0] credit_reserved_o
);

  localparam int unsigned FlitW = $bits(xreq_t);

  // Stored fields
  typedef struct packed {
    rz_xreq_kind_e        kind;
    logic [TxnIdW-1:0]    id;
    logic [AddrW-1:0]     addr;
    logic [LineBytes-1:0] mask;
    logic [LineW-1:0]     data;
    rz_amo_e              amo;
    logic                 size64;
    rz_order_e            order;
    rz_scope_e            scope;
    logic                 drain;
  } normal_t;

  typedef struct packed {
    logic                 done;
    logic [TxnIdW-1:0]    id;
    logic [LineAddrW-1:0] line;
    logic [LineBytes-1:0] mask;
    logic [LineW-1:0]     data;
  } reserved_t;

  // The packers drop the fields the crossbar fills in or the lane never carries
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic normal_t pack_normal(xreq_t flit);
    normal_t slot;
    slot.kind   = flit.kind;
    slot.id     = flit.id;
    slot.addr   = flit.addr;
    slot.mask   = flit.mask;
    slot.data   = flit.data;
    slot.amo    = flit.amo;
    slot.size64 = flit.size64;
    slot.order  = flit.order;
    slot.scope  = flit.scope;
    slot.drain  = flit.drain;
    return slot;
  endfunction

  function automatic reserved_t pack_reserved(xreq_t flit);
    reserved_t slot;
    slot.done = (flit.kind == RZ_XREQ_DRAIN_DONE);
    slot.id   = flit.id;
    slot.line = flit.addr[AddrW-1:OffsetW];
    slot.mask = flit.mask;
    slot.data = flit.data;
    return slot;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic xreq_t unpack_normal(normal_t slot);
    xreq_t flit;
    flit        = '0;
    flit.kind   = slot.kind;
    flit.id     = slot.id;
    flit.addr   = slot.addr;
    flit.mask   = slot.mask;
    flit.data   = slot.data;
    flit.amo    = slot.amo;
    flit.size64 = slot.size64;
    flit.order  = slot.order;
    flit.scope  = slot.scope;
    flit.drain  = slot.drain;
    return flit;
  endfunction

  function automatic xreq_t unpack_reserved(reserved_t slot);
    xreq_t flit;
    flit       = '0;
    flit.kind  = slot.done ? RZ_XREQ_DRAIN_DONE : RZ_XREQ_WRITE;
    flit.id    = slot.id;
    flit.addr  = {slot.line, OffsetW'(0)};
    flit.mask  = slot.mask;
    flit.data  = slot.data;
    flit.drain = !slot.done;
    return flit;
  endfunction

  // Send decode
  logic [NumCu-1:0] push_normal;
  logic [NumCu-1:0] push_reserved;

  always_comb begin
    for (int unsigned cu = 0; cu < NumCu; cu++) begin
      push_normal[cu] = push_valid_i[cu] && push_select_i[cu]
          && (push_lane_i[cu] == RZ_LANE_NORMAL);
      push_reserved[cu] = push_valid_i[cu] && push_select_i[cu]
          && (push_lane_i[cu] == RZ_LANE_RESERVED);
    end
  end

  // Crosspoint buffers
  logic      [NumCu-1:0] commit_normal;
  logic      [NumCu-1:0] commit_reserved;
  logic      [NumCu-1:0] head_normal_valid;
  logic      [NumCu-1:0] head_reserved_valid;
  logic      [NumCu-1:0] head_normal_valid_next;
  logic      [NumCu-1:0] head_reserved_valid_next;
  normal_t               push_normal_flit         [NumCu];
  reserved_t             push_reserved_flit       [NumCu];
  normal_t               normal_slot              [NumCu];
  reserved_t             reserved_slot            [NumCu];
  xreq_t                 head_normal              [NumCu];
  xreq_t                 head_reserved            [NumCu];

  for (genvar cu = 0; cu < NumCu; cu++) begin : g_cu
    assign push_normal_flit[cu]   = pack_normal(push_flit_i[cu]);
    assign push_reserved_flit[cu] = pack_reserved(push_flit_i[cu]);

    rz_xbar_xpoint #(
        .normal_t     (normal_t),
        .reserved_t   (reserved_t),
        .Depth        (Depth),
        .ReservedDepth(XreqReservedDepth)
    ) u_xpoint (
        .clk_i                     (clk_i),
        .rst_ni                    (rst_ni),
        .push_normal_i             (push_normal[cu]),
        .push_reserved_i           (push_reserved[cu]),
        .push_normal_flit_i        (push_normal_flit[cu]),
        .push_reserved_flit_i      (push_reserved_flit[cu]),
        .head_normal_valid_o       (head_normal_valid[cu]),
        .head_reserved_valid_o     (head_reserved_valid[cu]),
        .head_normal_valid_next_o  (head_normal_valid_next[cu]),
        .head_reserved_valid_next_o(head_reserved_valid_next[cu]),
        .head_normal_o             (normal_slot[cu]),
        .head_reserved_o           (reserved_slot[cu]),
        .pop_normal_i              (commit_normal[cu]),
        .pop_reserved_i            (commit_reserved[cu]),
        .credit_normal_o           (credit_normal_o[cu]),
        .credit_reserved_o         (credit_reserved_o[cu])
    );

    assign head_normal[cu]   = unpack_normal(normal_slot[cu]);
    assign head_reserved[cu] = unpack_reserved(reserved_slot[cu]);
  end

  // Outcome decode
  logic [NumCu-1:0] done_normal;
  logic [NumCu-1:0] done_reserved;

  always_comb begin
    done_normal   = '0;
    done_reserved = '0;
    for (int unsigned cu = 0; cu < NumCu; cu++) begin
      if (done_valid_i && (done_cu_i == CuIdW'(cu))) begin
        done_normal[cu]   = (done_lane_i == RZ_LANE_NORMAL);
        done_reserved[cu] = (done_lane_i == RZ_LANE_RESERVED);
      end
    end
  end

  assign commit_normal   = done_retry_i ? '0 : done_normal;
  assign commit_reserved = done_retry_i ? '0 : done_reserved;

  // Round-robin pick, as rz_rr_arb makes it: the lowest request at or above
  // the one-hot pointer, else the lowest request
  function automatic logic [NumCu-1:0] round_robin(logic [NumCu-1:0] request,
                                                   logic [NumCu-1:0] pointer);
    logic [NumCu-1:0] above;
    above = request & ~(pointer - 1'b1);
    if (above != '0) return above & (~above + 1'b1);
    return request & (~request + 1'b1);
  endfunction

  // One past the winner
  function automatic logic [NumCu-1:0] rotate(logic [NumCu-1:0] pick);
    return (pick << 1) | (pick >> (NumCu - 1));
  endfunction

  function automatic logic [CuW-1:0] index(logic [NumCu-1:0] pick);
    logic [CuW-1:0] found;
    found = '0;
    for (int unsigned cu = 0; cu < NumCu; cu++) begin
      if (pick[cu]) found = CuW'(cu);
    end
    return found;
  endfunction

  // Arbitration
  logic [NumCu-1:0] busy_normal_q;
  logic [NumCu-1:0] busy_reserved_q;
  logic [NumCu-1:0] pointer_normal_q;
  logic [NumCu-1:0] pointer_reserved_q;
  logic [NumCu-1:0] grant_normal_q;
  logic [NumCu-1:0] grant_reserved_q;
  logic             any_normal_q;
  logic             any_reserved_q;
  logic             offer_free;
  logic             load;
  logic             load_reserved;
  logic             load_normal;

  assign offer_free    = !req_valid_o || req_ready_i;
  assign load          = offer_free && (any_normal_q || any_reserved_q);
  assign load_reserved = offer_free && any_reserved_q;
  assign load_normal   = offer_free && any_normal_q && !any_reserved_q;

  // Head select, one-hot over both lanes
  logic  [FlitW-1:0] selected_bits;
  xreq_t             selected;

  always_comb begin
    selected_bits = '0;
    for (int unsigned cu = 0; cu < NumCu; cu++) begin
      selected_bits |= {FlitW{grant_reserved_q[cu]}} & head_reserved[cu];
      selected_bits |= {FlitW{grant_normal_q[cu] && !any_reserved_q}} & head_normal[cu];
    end
    selected    = xreq_t'(selected_bits);
    selected.cu = CuIdW'(any_reserved_q ? index(grant_reserved_q) : index(grant_normal_q));
  end

  // Next picks. The 16-way pick and the 619-bit select do not fit into one
  // cycle together, so we register the grants. Each cycle they are computed
  // from the values the head valid bits, busy bits and pointers take at the
  // next edge, which keeps the order of a pick made in the cycle of the load.
  logic [NumCu-1:0] loaded_normal;
  logic [NumCu-1:0] loaded_reserved;
  logic [NumCu-1:0] busy_normal_d;
  logic [NumCu-1:0] busy_reserved_d;
  logic [NumCu-1:0] pointer_normal_d;
  logic [NumCu-1:0] pointer_reserved_d;
  logic [NumCu-1:0] eligible_normal_d;
  logic [NumCu-1:0] eligible_reserved_d;

  assign loaded_normal       = load_normal ? grant_normal_q : '0;
  assign loaded_reserved     = load_reserved ? grant_reserved_q : '0;
  assign busy_normal_d       = (busy_normal_q | loaded_normal) & ~done_normal;
  assign busy_reserved_d     = (busy_reserved_q | loaded_reserved) & ~done_reserved;
  assign pointer_normal_d    = load_normal ? rotate(grant_normal_q) : pointer_normal_q;
  assign pointer_reserved_d  = load_reserved ? rotate(grant_reserved_q) : pointer_reserved_q;
  assign eligible_normal_d   = head_normal_valid_next & ~busy_normal_d;
  assign eligible_reserved_d = head_reserved_valid_next & ~busy_reserved_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_normal_q      <= '0;
      busy_reserved_q    <= '0;
      pointer_normal_q   <= NumCu'(1);
      pointer_reserved_q <= NumCu'(1);
      grant_normal_q     <= '0;
      grant_reserved_q   <= '0;
      any_normal_q       <= 1'b0;
      any_reserved_q     <= 1'b0;
    end else begin
      busy_normal_q      <= busy_normal_d;
      busy_reserved_q    <= busy_reserved_d;
      pointer_normal_q   <= pointer_normal_d;
      pointer_reserved_q <= pointer_reserved_d;
      grant_normal_q     <= round_robin(eligible_normal_d, pointer_normal_d);
      grant_reserved_q   <= round_robin(eligible_reserved_d, pointer_reserved_d);
      any_normal_q       <= (eligible_normal_d != '0);
      any_reserved_q     <= (eligible_reserved_d != '0);
    end
  end

  // Offer register
  logic     offer_valid_q;
  rz_lane_e offer_lane_q;
  xreq_t    offer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q <= 1'b0;
      offer_lane_q  <= RZ_LANE_NORMAL;
    end else if (offer_free) begin
      offer_valid_q <= load;
      offer_lane_q  <= any_reserved_q ? RZ_LANE_RESERVED : RZ_LANE_NORMAL;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) offer_q <= selected;
  end

  assign req_valid_o = offer_valid_q;
  assign req_o       = offer_q;
  assign req_lane_o  = offer_lane_q;

`ifndef SYNTHESIS
  logic [NumCu-1:0] offered_normal;
  logic [NumCu-1:0] offered_reserved;
  logic [NumCu-1:0] eligible_normal;
  logic [NumCu-1:0] eligible_reserved;

  // Heads that the registered picks must have chosen from
  assign eligible_normal   = head_normal_valid & ~busy_normal_q;
  assign eligible_reserved = head_reserved_valid & ~busy_reserved_q;

  always_comb begin
    offered_normal   = '0;
    offered_reserved = '0;
    for (int unsigned cu = 0; cu < NumCu; cu++) begin
      if (offer_valid_q && (offer_q.cu == CuIdW'(cu))) begin
        offered_normal[cu]   = (offer_lane_q == RZ_LANE_NORMAL);
        offered_reserved[cu] = (offer_lane_q == RZ_LANE_RESERVED);
      end
    end
  end

  // The slots must carry every field the L1 sends
  for (genvar cu = 0; cu < NumCu; cu++) begin : g_check_cu
    xreq_t sent;
    logic  normal_whole;
    logic  reserved_whole;

    always_comb begin
      sent           = push_flit_i[cu];
      sent.cu        = '0;
      normal_whole   = (unpack_normal(push_normal_flit[cu]) == sent);
      reserved_whole = (unpack_reserved(push_reserved_flit[cu]) == sent);
    end

    normal_slot_whole_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) push_normal[cu] |-> normal_whole);
    reserved_slot_whole_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) push_reserved[cu] |-> reserved_whole);
  end

  done_cu_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_i |-> (32'(done_cu_i) < NumCu));
  done_normal_in_bank_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (done_normal & ~(busy_normal_q & ~offered_normal)) == '0);
  done_reserved_in_bank_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (done_reserved & ~(busy_reserved_q & ~offered_reserved)) == '0);
  busy_has_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((busy_normal_q & ~head_normal_valid) | (busy_reserved_q & ~head_reserved_valid)) == '0);
  offer_is_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((offered_normal & ~busy_normal_q) | (offered_reserved & ~busy_reserved_q)) == '0);
  offer_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      req_o
  ) && $stable(
      req_lane_o
  ));
  grant_normal_current_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_normal_q == round_robin(
      eligible_normal, pointer_normal_q
  ));
  grant_reserved_current_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_reserved_q == round_robin(
      eligible_reserved, pointer_reserved_q
  ));
  any_normal_current_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) any_normal_q == (eligible_normal != '0));
  any_reserved_current_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      any_reserved_q == (eligible_reserved != '0));
  pointer_normal_onehot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(pointer_normal_q));
  pointer_reserved_onehot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(pointer_reserved_q));
  offer_low_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !req_valid_o);
`endif

endmodule
