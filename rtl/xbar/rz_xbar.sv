// CU-to-L2 crossbar: a buffered request network and a mirrored response
// network, each with a normal lane and a reserved lane for drain traffic.
// Every (source, destination) pair has its own crosspoint buffer, whose free
// slots the sender counts as credits, so a blocked pair holds up nobody else.
// A request names its banks in a mask, and a normal-lane fence may name
// several, each of which takes its own copy and returns its own credit.
// Each direction takes two cycles, one into the crosspoint buffer and one
// through the output register, and a credit comes back as a one-cycle pulse.
module rz_xbar
  import rz_pkg::*;
#(
    parameter rz_cfg_t Cfg = RzDefaultCfg,
    parameter type xreq_t = rz_xreq_t,
    parameter type xrsp_t = rz_xrsp_t,
    localparam int unsigned NumCu = Cfg.num_cu,
    localparam int unsigned NumBanks = Cfg.num_banks
) (
    input logic clk_i,
    input logic rst_ni,

    // CU side, requests
    input  logic     [   NumCu-1:0] cu_req_valid_i,
    input  xreq_t                   cu_req_i                [NumCu],
    input  logic     [NumBanks-1:0] cu_req_banks_i          [NumCu],
    input  rz_lane_e                cu_req_lane_i           [NumCu],
    output logic     [NumBanks-1:0] cu_req_credit_normal_o  [NumCu],
    output logic     [NumBanks-1:0] cu_req_credit_reserved_o[NumCu],

    // Bank side, requests
    output logic     [NumBanks-1:0] bank_req_valid_o,
    input  logic     [NumBanks-1:0] bank_req_ready_i,
    output xreq_t                   bank_req_o       [NumBanks],
    output rz_lane_e                bank_req_lane_o  [NumBanks],
    input  logic     [NumBanks-1:0] bank_done_valid_i,
    input  logic     [   CuIdW-1:0] bank_done_cu_i   [NumBanks],
    input  rz_lane_e                bank_done_lane_i [NumBanks],
    input  logic     [NumBanks-1:0] bank_done_retry_i,

    // Bank side, responses
    input  logic     [NumBanks-1:0] bank_rsp_valid_i,
    input  xrsp_t                   bank_rsp_i                [NumBanks],
    input  logic     [   CuIdW-1:0] bank_rsp_cu_i             [NumBanks],
    input  rz_lane_e                bank_rsp_lane_i           [NumBanks],
    output logic     [   NumCu-1:0] bank_rsp_credit_normal_o  [NumBanks],
    output logic     [   NumCu-1:0] bank_rsp_credit_reserved_o[NumBanks],

    // CU side, responses
    output logic  [NumCu-1:0] cu_rsp_valid_o,
    output xrsp_t             cu_rsp_o      [NumCu]
);

  // Configuration checks
  localparam bit BanksPowerOfTwo = (NumBanks & (NumBanks - 1)) == 0;

  if (NumCu < 2 || NumCu > MaxCu) begin : g_bad_num_cu
    $error("rz_xbar: num_cu must be 2 to %0d", MaxCu);
  end
  if (NumBanks < 1 || NumBanks > MaxBanks || !BanksPowerOfTwo) begin : g_bad_num_banks
    $error("rz_xbar: num_banks must be a power of two from 1 to %0d", MaxBanks);
  end
  if (Cfg.xbar_depth < 1 || Cfg.xbar_depth > 4) begin : g_bad_depth
    $error("rz_xbar: xbar_depth must be 1 to 4");
  end

  // Request network
  rz_xbar_req_net #(
      .xreq_t  (xreq_t),
      .NumCu   (NumCu),
      .NumBanks(NumBanks),
      .Depth   (Cfg.xbar_depth)
  ) u_req_net (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cu_valid_i          (cu_req_valid_i),
      .cu_flit_i           (cu_req_i),
      .cu_banks_i          (cu_req_banks_i),
      .cu_lane_i           (cu_req_lane_i),
      .cu_credit_normal_o  (cu_req_credit_normal_o),
      .cu_credit_reserved_o(cu_req_credit_reserved_o),
      .bank_valid_o        (bank_req_valid_o),
      .bank_ready_i        (bank_req_ready_i),
      .bank_flit_o         (bank_req_o),
      .bank_lane_o         (bank_req_lane_o),
      .bank_done_valid_i   (bank_done_valid_i),
      .bank_done_cu_i      (bank_done_cu_i),
      .bank_done_lane_i    (bank_done_lane_i),
      .bank_done_retry_i   (bank_done_retry_i)
  );

  // Response network
  rz_xbar_rsp_net #(
      .xrsp_t  (xrsp_t),
      .NumCu   (NumCu),
      .NumBanks(NumBanks),
      .Depth   (Cfg.xbar_depth)
  ) u_rsp_net (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .bank_valid_i          (bank_rsp_valid_i),
      .bank_flit_i           (bank_rsp_i),
      .bank_cu_i             (bank_rsp_cu_i),
      .bank_lane_i           (bank_rsp_lane_i),
      .bank_credit_normal_o  (bank_rsp_credit_normal_o),
      .bank_credit_reserved_o(bank_rsp_credit_reserved_o),
      .cu_valid_o            (cu_rsp_valid_o),
      .cu_flit_o             (cu_rsp_o)
  );

`ifndef SYNTHESIS
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_check_bank
    cu_field_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bank_req_valid_o[bank] |-> (32'(bank_req_o[bank].cu) < NumCu));
  end

  for (genvar cu = 0; cu < NumCu; cu++) begin : g_check_cu
    bank_field_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cu_rsp_valid_o[cu] |-> (32'(cu_rsp_o[cu].bank) < NumBanks));
  end
`endif

endmodule
