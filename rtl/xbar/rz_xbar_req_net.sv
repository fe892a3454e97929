// Request network: NUM_CU x NUM_BANKS crosspoints held at the bank side, with
// the credits for every (CU, bank, lane) counted at the CU side. A flit sent
// with a credit is written straight into its crosspoint buffer, and the
// credit comes back in the cycle the bank commits the flit.
module rz_xbar_req_net
  import rz_pkg::*;
#(
    parameter type xreq_t = rz_xreq_t,
    parameter int unsigned NumCu = 16,
    parameter int unsigned NumBanks = 8,
    parameter int unsigned Depth = RzDefaultCfg.xbar_depth,
    localparam int unsigned BankW = rz_clog2(NumBanks),
    localparam int unsigned LevelW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // CU side
    input  logic     [   NumCu-1:0] cu_valid_i,
    input  xreq_t                   cu_flit_i           [NumCu],
    input  logic     [   BankW-1:0] cu_bank_i           [NumCu],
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

  // Send decode, indexed by bank then CU
  logic [NumCu-1:0] send_normal    [NumBanks];
  logic [NumCu-1:0] send_reserved  [NumBanks];
  logic [NumCu-1:0] commit_normal  [NumBanks];
  logic [NumCu-1:0] commit_reserved[NumBanks];

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      for (int unsigned cu = 0; cu < NumCu; cu++) begin
        send_normal[bank][cu] = cu_valid_i[cu] && (cu_bank_i[cu] == BankW'(bank))
            && (cu_lane_i[cu] == RZ_LANE_NORMAL);
        send_reserved[bank][cu] = cu_valid_i[cu] && (cu_bank_i[cu] == BankW'(bank))
            && (cu_lane_i[cu] == RZ_LANE_RESERVED);
      end
    end
  end

  // Credits at the CU side
  logic [LevelW-1:0] credits_normal  [NumCu][NumBanks];
  logic              credits_reserved[NumCu][NumBanks];

  for (genvar cu = 0; cu < NumCu; cu++) begin : g_cu
    for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
      rz_xbar_credit #(
          .Depth(Depth)
      ) u_credit_normal (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .take_i  (send_normal[bank][cu]),
          .return_i(commit_normal[bank][cu]),
          .credit_o(cu_credit_normal_o[cu][bank]),
          .count_o (credits_normal[cu][bank])
      );

      rz_xbar_credit #(
          .Depth(1)
      ) u_credit_reserved (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .take_i  (send_reserved[bank][cu]),
          .return_i(commit_reserved[bank][cu]),
          .credit_o(cu_credit_reserved_o[cu][bank]),
          .count_o (credits_reserved[cu][bank])
      );
    end
  end

  // Bank columns
  logic [LevelW-1:0] level_normal  [NumBanks][NumCu];
  logic              level_reserved[NumBanks][NumCu];

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    rz_xbar_req_bank #(
        .xreq_t(xreq_t),
        .NumCu (NumCu),
        .Depth (Depth)
    ) u_bank (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .push_normal_i    (send_normal[bank]),
        .push_reserved_i  (send_reserved[bank]),
        .push_flit_i      (cu_flit_i),
        .req_valid_o      (bank_valid_o[bank]),
        .req_ready_i      (bank_ready_i[bank]),
        .req_o            (bank_flit_o[bank]),
        .req_lane_o       (bank_lane_o[bank]),
        .done_valid_i     (bank_done_valid_i[bank]),
        .done_cu_i        (bank_done_cu_i[bank]),
        .done_lane_i      (bank_done_lane_i[bank]),
        .done_retry_i     (bank_done_retry_i[bank]),
        .commit_normal_o  (commit_normal[bank]),
        .commit_reserved_o(commit_reserved[bank]),
        .level_normal_o   (level_normal[bank]),
        .level_reserved_o (level_reserved[bank])
    );
  end

`ifndef SYNTHESIS
  // Every slot is either a credit at the CU or a flit at the bank.
  for (genvar cu = 0; cu < NumCu; cu++) begin : g_check_cu
    for (genvar bank = 0; bank < NumBanks; bank++) begin : g_check_bank
      normal_slots_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          32'(credits_normal[cu][bank]) + 32'(level_normal[bank][cu]) == Depth);
      reserved_slots_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          32'(credits_reserved[cu][bank]) + 32'(level_reserved[bank][cu]) == 1);
      send_normal_with_credit_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          send_normal[bank][cu] |-> cu_credit_normal_o[cu][bank]);
      send_reserved_with_credit_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          send_reserved[bank][cu] |-> cu_credit_reserved_o[cu][bank]);
    end

    bank_in_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cu_valid_i[cu] |-> (32'(cu_bank_i[cu]) < NumBanks));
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
