// rz_xbar with its sizes as plain integer parameters, for lint at each build
// The reset comes from rz_reset_sync in the product. Here it reaches the
// asynchronous resets and the assertions' disable iff directly.
/* verilator lint_off SYNCASYNCNET */
module rz_xbar_build
  import rz_pkg::*;
#(
    parameter int unsigned NumCu = 16,
    parameter int unsigned NumBanks = 8,
    parameter int unsigned XbarDepth = 2,
    localparam rz_cfg_t Cfg = '{
        num_cu: NumCu,
        num_banks: NumBanks,
        det_entries: RzDefaultCfg.det_entries,
        sync_slots: RzDefaultCfg.sync_slots,
        xbar_depth: XbarDepth,
        wbq_depth: RzDefaultCfg.wbq_depth,
        addr_w: AddrW
    }
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic     [   NumCu-1:0] cu_req_valid_i,
    input  rz_xreq_t                cu_req_i                  [   NumCu],
    input  logic     [NumBanks-1:0] cu_req_banks_i            [   NumCu],
    input  rz_lane_e                cu_req_lane_i             [   NumCu],
    output logic     [NumBanks-1:0] cu_req_credit_normal_o    [   NumCu],
    output logic     [NumBanks-1:0] cu_req_credit_reserved_o  [   NumCu],
    output logic     [NumBanks-1:0] bank_req_valid_o,
    input  logic     [NumBanks-1:0] bank_req_ready_i,
    output rz_xreq_t                bank_req_o                [NumBanks],
    output rz_lane_e                bank_req_lane_o           [NumBanks],
    input  logic     [NumBanks-1:0] bank_done_valid_i,
    input  logic     [   CuIdW-1:0] bank_done_cu_i            [NumBanks],
    input  rz_lane_e                bank_done_lane_i          [NumBanks],
    input  logic     [NumBanks-1:0] bank_done_retry_i,
    input  logic     [NumBanks-1:0] bank_rsp_valid_i,
    input  rz_xrsp_t                bank_rsp_i                [NumBanks],
    input  logic     [   CuIdW-1:0] bank_rsp_cu_i             [NumBanks],
    input  rz_lane_e                bank_rsp_lane_i           [NumBanks],
    output logic     [   NumCu-1:0] bank_rsp_credit_normal_o  [NumBanks],
    output logic     [   NumCu-1:0] bank_rsp_credit_reserved_o[NumBanks],
    output logic     [   NumCu-1:0] cu_rsp_valid_o,
    output rz_xrsp_t                cu_rsp_o                  [   NumCu]
);

  rz_xbar #(
      .Cfg   (Cfg),
      .xreq_t(rz_xreq_t),
      .xrsp_t(rz_xrsp_t)
  ) u_xbar (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .cu_req_valid_i            (cu_req_valid_i),
      .cu_req_i                  (cu_req_i),
      .cu_req_banks_i            (cu_req_banks_i),
      .cu_req_lane_i             (cu_req_lane_i),
      .cu_req_credit_normal_o    (cu_req_credit_normal_o),
      .cu_req_credit_reserved_o  (cu_req_credit_reserved_o),
      .bank_req_valid_o          (bank_req_valid_o),
      .bank_req_ready_i          (bank_req_ready_i),
      .bank_req_o                (bank_req_o),
      .bank_req_lane_o           (bank_req_lane_o),
      .bank_done_valid_i         (bank_done_valid_i),
      .bank_done_cu_i            (bank_done_cu_i),
      .bank_done_lane_i          (bank_done_lane_i),
      .bank_done_retry_i         (bank_done_retry_i),
      .bank_rsp_valid_i          (bank_rsp_valid_i),
      .bank_rsp_i                (bank_rsp_i),
      .bank_rsp_cu_i             (bank_rsp_cu_i),
      .bank_rsp_lane_i           (bank_rsp_lane_i),
      .bank_rsp_credit_normal_o  (bank_rsp_credit_normal_o),
      .bank_rsp_credit_reserved_o(bank_rsp_credit_reserved_o),
      .cu_rsp_valid_o            (cu_rsp_valid_o),
      .cu_rsp_o                  (cu_rsp_o)
  );

endmodule
/* verilator lint_on SYNCASYNCNET */
