// Request network: NUM_CU x NUM_BANKS crosspoints held in the bank columns.
// The CUs count their own credits, so a flit that arrives is written straight
// into its crosspoint, and the column returns the credit as a pulse the cycle
// after the bank commits the flit. A send carries one bit per bank that takes
// it (several only for a normal-lane fence), and every column gets its own bit
// of each CU's mask, so this level holds only wires. It also turns the pulses
// from bank order into CU order.
module rz_xbar_req_net
  import rz_pkg::*;
#(
    parameter type xreq_t = rz_xreq_t,
    parameter int unsigned NumCu = 16,
    parameter int unsigned NumBanks = 8,
    parameter int unsigned Depth = RzDefaultCfg.xbar_depth
) (
    input logic clk_i,
    input logic rst_ni,

    // CU side
    input  logic     [   NumCu-1:0] cu_valid_i,
    input  xreq_t                   cu_flit_i           [NumCu],
    input  logic     [NumBanks-1:0] cu_banks_i          [NumCu],
    input  rz_lane_e                cu_lane_i           [NumCu],
    output logic     [NumBanks-1:0] cu_credit_normal_o  [NumCu],
    output logic     [NumBanks-1:0] cu_credit_reserved_o[NumCu],

    // Bank side
    output logic     [NumBanks-1:0] bank_valid_o,
    input  logic     [NumBanks-1:0] bank_ready_i,
    output xreq_t                   bank_flit_o      [NumBanks],
    output rz_lane_e                bank_lane_o      [NumBanks],
    input  logic     [NumBanks-1:0] bank_done_valid_i,
    input  logic     [   CuIdW-1:0] bank_done_cu_i   [NumBanks],
    input  rz_lane_e                bank_done_lane_i [NumBanks],
    input  logic     [NumBanks-1:0] bank_done_retry_i
);

  // Mask bits in bank order
  logic [NumCu-1:0] push_select[NumBanks];

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_select
    for (genvar cu = 0; cu < NumCu; cu++) begin : g_cu
      assign push_select[bank][cu] = cu_banks_i[cu][bank];
    end
  end

  // Bank columns
  logic [NumCu-1:0] credit_normal  [NumBanks];
  logic [NumCu-1:0] credit_reserved[NumBanks];

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    rz_xbar_req_bank #(
        .xreq_t(xreq_t),
        .NumCu (NumCu),
        .Depth (Depth)
    ) u_bank (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .push_valid_i     (cu_valid_i),
        .push_select_i    (push_select[bank]),
        .push_lane_i      (cu_lane_i),
        .push_flit_i      (cu_flit_i),
        .req_valid_o      (bank_valid_o[bank]),
        .req_ready_i      (bank_ready_i[bank]),
        .req_o            (bank_flit_o[bank]),
        .req_lane_o       (bank_lane_o[bank]),
        .done_valid_i     (bank_done_valid_i[bank]),
        .done_cu_i        (bank_done_cu_i[bank]),
        .done_lane_i      (bank_done_lane_i[bank]),
        .done_retry_i     (bank_done_retry_i[bank]),
        .credit_normal_o  (credit_normal[bank]),
        .credit_reserved_o(credit_reserved[bank])
    );
  end

  // Credit pulses in CU order
  for (genvar cu = 0; cu < NumCu; cu++) begin : g_cu
    for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
      assign cu_credit_normal_o[cu][bank]   = credit_normal[bank][cu];
      assign cu_credit_reserved_o[cu][bank] = credit_reserved[bank][cu];
    end
  end

`ifndef SYNTHESIS
  for (genvar cu = 0; cu < NumCu; cu++) begin : g_check_cu
    logic one_bank;

    assign one_bank = $onehot(cu_banks_i[cu]);

    some_bank_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cu_valid_i[cu] |-> (cu_banks_i[cu] != '0));
    reserved_one_bank_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cu_valid_i[cu] && (cu_lane_i[cu] == RZ_LANE_RESERVED) |-> one_bank);
    several_banks_fence_only_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cu_valid_i[cu] && !one_bank
        |-> (cu_lane_i[cu] == RZ_LANE_NORMAL) && (cu_flit_i[cu].kind == RZ_XREQ_FENCE));
    reserved_drain_only_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cu_valid_i[cu] && (cu_lane_i[cu] == RZ_LANE_RESERVED)
        |-> ((cu_flit_i[cu].kind == RZ_XREQ_WRITE) && cu_flit_i[cu].drain)
            || (cu_flit_i[cu].kind == RZ_XREQ_DRAIN_DONE));
    credits_low_in_reset_a :
    assert property (@(posedge clk_i)
        !rst_ni |-> (cu_credit_normal_o[cu] == '0) && (cu_credit_reserved_o[cu] == '0));
  end

  valid_low_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> (bank_valid_o == '0));
`endif

endmodule
