// Response side of one CU: a crosspoint FIFO and a reserved slot per bank,
// feeding one output register. Every bank's send comes straight from the
// bank's output register, and the row picks out its own sends by comparing
// the cu field with its index. The L1 takes a response every cycle, so a head
// is popped as soon as it wins, drain commands ahead of normal responses and
// each class round-robin over the banks. The pop sends the bank a credit pulse
// in the next cycle, the cycle the flit reaches the L1. The buffers drop the
// bank field, and a reserved slot is only a valid bit because a drain command
// carries nothing else.
module rz_xbar_rsp_cu
  import rz_pkg::*;
#(
    parameter type xrsp_t = rz_xrsp_t,
    parameter int unsigned NumBanks = 8,
    parameter int unsigned Depth = RzDefaultCfg.xbar_depth,
    localparam int unsigned BankW = (NumBanks > 1) ? $clog2(NumBanks) : 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [CuIdW-1:0] cu_index_i,

    // Sends from the banks
    input logic     [NumBanks-1:0] push_valid_i,
    input logic     [   CuIdW-1:0] push_cu_i   [NumBanks],
    input rz_lane_e                push_lane_i [NumBanks],
    input xrsp_t                   push_flit_i [NumBanks],

    // Delivery to the L1
    output logic  rsp_valid_o,
    output xrsp_t rsp_o,

    // Credit pulses, one per pop
    output logic [NumBanks-1:0] credit_normal_o,
    output logic [NumBanks-1:0] credit_reserved_o
);

  localparam int unsigned FlitW = $bits(xrsp_t);

  // Stored fields
  typedef struct packed {
    rz_xrsp_kind_e     kind;
    logic [TxnIdW-1:0] id;
    logic [LineW-1:0]  data;
    logic              err;
    logic              inval;
  } normal_t;

  // The packer drops the bank field, which the crossbar fills in
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic normal_t pack_normal(xrsp_t flit);
    normal_t slot;
    slot.kind  = flit.kind;
    slot.id    = flit.id;
    slot.data  = flit.data;
    slot.err   = flit.err;
    slot.inval = flit.inval;
    return slot;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic xrsp_t unpack_normal(normal_t slot);
    xrsp_t flit;
    flit       = '0;
    flit.kind  = slot.kind;
    flit.id    = slot.id;
    flit.data  = slot.data;
    flit.err   = slot.err;
    flit.inval = slot.inval;
    return flit;
  endfunction

  function automatic xrsp_t drain_command();
    xrsp_t flit;
    flit      = '0;
    flit.kind = RZ_XRSP_DRAIN_CMD;
    return flit;
  endfunction

  // Send decode
  logic [NumBanks-1:0] push_normal;
  logic [NumBanks-1:0] push_reserved;

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      push_normal[bank] = push_valid_i[bank] && (push_cu_i[bank] == cu_index_i)
          && (push_lane_i[bank] == RZ_LANE_NORMAL);
      push_reserved[bank] = push_valid_i[bank] && (push_cu_i[bank] == cu_index_i)
          && (push_lane_i[bank] == RZ_LANE_RESERVED);
    end
  end

  // Crosspoint buffers
  logic    [NumBanks-1:0] pop_normal;
  logic    [NumBanks-1:0] pop_reserved;
  logic    [NumBanks-1:0] head_normal_valid;
  logic    [NumBanks-1:0] head_reserved_valid;
  normal_t                push_normal_flit    [NumBanks];
  normal_t                normal_slot         [NumBanks];
  xrsp_t                  head_normal         [NumBanks];
  xrsp_t                  head_reserved       [NumBanks];

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    // A drain command is rebuilt at the head, so the empty slot goes unread.
    // The row picks in the cycle it pops and reads no next head valid.
    /* verilator lint_off UNUSEDSIGNAL */
    logic reserved_slot;
    logic normal_valid_next;
    logic reserved_valid_next;
    /* verilator lint_on UNUSEDSIGNAL */

    assign push_normal_flit[bank] = pack_normal(push_flit_i[bank]);

    rz_xbar_xpoint #(
        .normal_t       (normal_t),
        .reserved_t     (logic),
        .Depth          (Depth),
        .ReservedDepth  (1),
        .ReservedPayload(1'b0)
    ) u_xpoint (
        .clk_i                     (clk_i),
        .rst_ni                    (rst_ni),
        .push_normal_i             (push_normal[bank]),
        .push_reserved_i           (push_reserved[bank]),
        .push_normal_flit_i        (push_normal_flit[bank]),
        .push_reserved_flit_i      (1'b0),
        .head_normal_valid_o       (head_normal_valid[bank]),
        .head_reserved_valid_o     (head_reserved_valid[bank]),
        .head_normal_valid_next_o  (normal_valid_next),
        .head_reserved_valid_next_o(reserved_valid_next),
        .head_normal_o             (normal_slot[bank]),
        .head_reserved_o           (reserved_slot),
        .pop_normal_i              (pop_normal[bank]),
        .pop_reserved_i            (pop_reserved[bank]),
        .credit_normal_o           (credit_normal_o[bank]),
        .credit_reserved_o         (credit_reserved_o[bank])
    );

    assign head_normal[bank]   = unpack_normal(normal_slot[bank]);
    assign head_reserved[bank] = drain_command();
  end

  // Arbitration
  logic [NumBanks-1:0] grant_normal;
  logic [NumBanks-1:0] grant_reserved;
  logic [   BankW-1:0] grant_normal_idx;
  logic [   BankW-1:0] grant_reserved_idx;
  logic                any_normal;
  logic                any_reserved;

  if (NumBanks > 1) begin : g_arb
    rz_rr_arb #(
        .N(NumBanks)
    ) u_arb_reserved (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (head_reserved_valid),
        .advance_i    (1'b1),
        .grant_o      (grant_reserved),
        .grant_idx_o  (grant_reserved_idx),
        .grant_valid_o(any_reserved)
    );

    rz_rr_arb #(
        .N(NumBanks)
    ) u_arb_normal (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (head_normal_valid),
        .advance_i    (!any_reserved),
        .grant_o      (grant_normal),
        .grant_idx_o  (grant_normal_idx),
        .grant_valid_o(any_normal)
    );
  end else begin : g_single_bank
    assign grant_reserved     = head_reserved_valid;
    assign grant_normal       = head_normal_valid;
    assign grant_reserved_idx = '0;
    assign grant_normal_idx   = '0;
    assign any_reserved       = head_reserved_valid[0];
    assign any_normal         = head_normal_valid[0];
  end

  assign pop_reserved = grant_reserved;
  assign pop_normal   = any_reserved ? '0 : grant_normal;

  // Head select, one-hot over both lanes
  logic  [FlitW-1:0] selected_bits;
  xrsp_t             selected;

  always_comb begin
    selected_bits = '0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      selected_bits |= {FlitW{pop_reserved[bank]}} & head_reserved[bank];
      selected_bits |= {FlitW{pop_normal[bank]}} & head_normal[bank];
    end
    selected      = xrsp_t'(selected_bits);
    selected.bank = BankIdW'(any_reserved ? grant_reserved_idx : grant_normal_idx);
  end

  // Output register
  logic  rsp_valid_q;
  xrsp_t rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rsp_valid_q <= 1'b0;
    else rsp_valid_q <= any_reserved || any_normal;
  end

  always_ff @(posedge clk_i) begin
    if (any_reserved || any_normal) rsp_q <= selected;
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = rsp_q;

`ifndef SYNTHESIS
  // The slots must carry every field the bank sends
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_check_bank
    xrsp_t sent;
    logic  normal_whole;
    logic  reserved_whole;

    always_comb begin
      sent           = push_flit_i[bank];
      sent.bank      = '0;
      normal_whole   = (unpack_normal(push_normal_flit[bank]) == sent);
      reserved_whole = (drain_command() == sent);
    end

    normal_slot_whole_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) push_normal[bank] |-> normal_whole);
    reserved_slot_whole_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) push_reserved[bank] |-> reserved_whole);
  end

  index_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $stable(cu_index_i));

  one_pop_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({pop_normal, pop_reserved}));
  rsp_low_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !rsp_valid_o);
`endif

endmodule
