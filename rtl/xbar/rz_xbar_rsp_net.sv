// Response network: NUM_BANKS x NUM_CU crosspoints held at the L1 side, with
// the credits for every (bank, CU, lane) counted at the bank side. A credit
// comes back in the cycle its flit wins the L1's output register.
module rz_xbar_rsp_net
  import rz_pkg::*;
#(
    parameter type xrsp_t = rz_xrsp_t,
    parameter int unsigned NumCu = 16,
    parameter int unsigned NumBanks = 8,
    parameter int unsigned Depth = RzDefaultCfg.xbar_depth,
    localparam int unsigned LevelW = $clog2(Depth + 1)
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

  // Send decode, indexed by CU then bank
  logic [NumBanks-1:0] send_normal  [NumCu];
  logic [NumBanks-1:0] send_reserved[NumCu];
  logic [NumBanks-1:0] pop_normal   [NumCu];
  logic [NumBanks-1:0] pop_reserved [NumCu];

  always_comb begin
    for (int unsigned cu = 0; cu < NumCu; cu++) begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        send_normal[cu][bank] = bank_valid_i[bank] && (bank_cu_i[bank] == CuIdW'(cu))
            && (bank_lane_i[bank] == RZ_LANE_NORMAL);
        send_reserved[cu][bank] = bank_valid_i[bank] && (bank_cu_i[bank] == CuIdW'(cu))
            && (bank_lane_i[bank] == RZ_LANE_RESERVED);
      end
    end
  end

  // Credits at the bank side
  logic [LevelW-1:0] credits_normal  [NumBanks][NumCu];
  logic              credits_reserved[NumBanks][NumCu];

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    for (genvar cu = 0; cu < NumCu; cu++) begin : g_cu
      rz_xbar_credit #(
          .Depth(Depth)
      ) u_credit_normal (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .take_i  (send_normal[cu][bank]),
          .return_i(pop_normal[cu][bank]),
          .credit_o(bank_credit_normal_o[bank][cu]),
          .count_o (credits_normal[bank][cu])
      );

      rz_xbar_credit #(
          .Depth(1)
      ) u_credit_reserved (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .take_i  (send_reserved[cu][bank]),
          .return_i(pop_reserved[cu][bank]),
          .credit_o(bank_credit_reserved_o[bank][cu]),
          .count_o (credits_reserved[bank][cu])
      );
    end
  end

  // CU rows
  logic [LevelW-1:0] level_normal  [NumCu][NumBanks];
  logic              level_reserved[NumCu][NumBanks];

  for (genvar cu = 0; cu < NumCu; cu++) begin : g_cu
    rz_xbar_rsp_cu #(
        .xrsp_t  (xrsp_t),
        .NumBanks(NumBanks),
        .Depth   (Depth)
    ) u_cu (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .push_normal_i   (send_normal[cu]),
        .push_reserved_i (send_reserved[cu]),
        .push_flit_i     (bank_flit_i),
        .rsp_valid_o     (cu_valid_o[cu]),
        .rsp_o           (cu_flit_o[cu]),
        .pop_normal_o    (pop_normal[cu]),
        .pop_reserved_o  (pop_reserved[cu]),
        .level_normal_o  (level_normal[cu]),
        .level_reserved_o(level_reserved[cu])
    );
  end

`ifndef SYNTHESIS
  // Every slot is either a credit at the bank or a flit at the L1.
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_check_bank
    for (genvar cu = 0; cu < NumCu; cu++) begin : g_check_cu
      normal_slots_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          32'(credits_normal[bank][cu]) + 32'(level_normal[cu][bank]) == Depth);
      reserved_slots_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          32'(credits_reserved[bank][cu]) + 32'(level_reserved[cu][bank]) == 1);
      send_normal_with_credit_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          send_normal[cu][bank] |-> bank_credit_normal_o[bank][cu]);
      send_reserved_with_credit_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          send_reserved[cu][bank] |-> bank_credit_reserved_o[bank][cu]);
    end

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
