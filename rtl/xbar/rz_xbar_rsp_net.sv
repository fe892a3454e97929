// Response network: NUM_BANKS x NUM_CU crosspoints held in the CU rows. The
// banks count their own credits, and a row returns a credit as a pulse in the
// cycle its flit reaches the L1. Every row sees every bank's send and decodes
// its own pushes, so this level holds only wires. It gives each row its index
// and turns the pulses from CU order into bank order.
module rz_xbar_rsp_net
  import rz_pkg::*;
#(
    parameter type xrsp_t = rz_xrsp_t,
    parameter int unsigned NumCu = 16,
    parameter int unsigned NumBanks = 8,
    parameter int unsigned Depth = RzDefaultCfg.xbar_depth
) (
    input logic clk_i,
    input logic rst_ni,

    // Bank side
    input  logic     [NumBanks-1:0] bank_valid_i,
    input  xrsp_t                   bank_flit_i           [NumBanks],
    input  logic     [   CuIdW-1:0] bank_cu_i             [NumBanks],
    input  rz_lane_e                bank_lane_i           [NumBanks],
    output logic     [   NumCu-1:0] bank_credit_normal_o  [NumBanks],
    output logic     [   NumCu-1:0] bank_credit_reserved_o[NumBanks],

    // CU side
    output logic  [NumCu-1:0] cu_valid_o,
    output xrsp_t             cu_flit_o [NumCu]
);

  // CU rows
  logic [NumBanks-1:0] credit_normal  [NumCu];
  logic [NumBanks-1:0] credit_reserved[NumCu];

  for (genvar cu = 0; cu < NumCu; cu++) begin : g_cu
    rz_xbar_rsp_cu #(
        .xrsp_t  (xrsp_t),
        .NumBanks(NumBanks),
        .Depth   (Depth)
    ) u_cu (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .cu_index_i       (CuIdW'(cu)),
        .push_valid_i     (bank_valid_i),
        .push_cu_i        (bank_cu_i),
        .push_lane_i      (bank_lane_i),
        .push_flit_i      (bank_flit_i),
        .rsp_valid_o      (cu_valid_o[cu]),
        .rsp_o            (cu_flit_o[cu]),
        .credit_normal_o  (credit_normal[cu]),
        .credit_reserved_o(credit_reserved[cu])
    );
  end

  // Credit pulses in bank order
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    for (genvar cu = 0; cu < NumCu; cu++) begin : g_cu
      assign bank_credit_normal_o[bank][cu]   = credit_normal[cu][bank];
      assign bank_credit_reserved_o[bank][cu] = credit_reserved[cu][bank];
    end
  end

`ifndef SYNTHESIS
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_check_bank
    cu_in_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bank_valid_i[bank] |-> (32'(bank_cu_i[bank]) < NumCu));
    reserved_drain_only_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bank_valid_i[bank] |-> ((bank_lane_i[bank] == RZ_LANE_RESERVED)
            == (bank_flit_i[bank].kind == RZ_XRSP_DRAIN_CMD)));
    credits_low_in_reset_a :
    assert property (@(posedge clk_i)
        !rst_ni |-> (bank_credit_normal_o[bank] == '0) && (bank_credit_reserved_o[bank] == '0));
  end

  valid_low_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> (cu_valid_o == '0));
`endif

endmodule
