module rz_xbar
  import rz_pkg::*;
#(
    parameter rz_cfg_t Cfg = RzDefaultCfg,
    parameter type xreq_t = rz_xreq_t,
    parameter type xrsp_t = rz_xrsp_t,
    localparam int unsigned NumCu = Cfg.num_cu,
    localparam int unsigned NumBanks = Cfg.num_banks,
    localparam int unsigned BankW = rz_clog2(Cfg.num_banks)
) (
    input  logic                clk_i,
    input  logic                rst_ni,

    // CU side, requests
    input  logic [NumCu-1:0]    cu_req_valid_i,
    input  xreq_t               cu_req_i        [NumCu],
    input  logic [BankW-1:0]    cu_req_bank_i   [NumCu],
    input  rz_lane_e            cu_req_lane_i   [NumCu],
    output logic [NumBanks-1:0] cu_req_credit_normal_o   [NumCu],
    output logic [NumBanks-1:0] cu_req_credit_reserved_o [NumCu],

    // Bank side, requests
    output logic [NumBanks-1:0] bank_req_valid_o,
    input  logic [NumBanks-1:0] bank_req_ready_i,
    output xreq_t               bank_req_o      [NumBanks],
    output rz_lane_e            bank_req_lane_o [NumBanks],
    input  logic [NumBanks-1:0] bank_done_valid_i,
    input  logic [CuIdW-1:0]    bank_done_cu_i   [NumBanks],
    input  rz_lane_e            bank_done_lane_i [NumBanks],
    input  logic [NumBanks-1:0] bank_done_retry_i,

    // Bank side, responses
    input  logic [NumBanks-1:0] bank_rsp_valid_i,
    input  xrsp_t               bank_rsp_i      [NumBanks],
    input  logic [CuIdW-1:0]    bank_rsp_cu_i   [NumBanks],
    input  rz_lane_e            bank_rsp_lane_i [NumBanks],
    output logic [NumCu-1:0]    bank_rsp_credit_normal_o   [NumBanks],
    output logic [NumCu-1:0]    bank_rsp_credit_reserved_o [NumBanks],

    // CU side, responses
    output logic [NumCu-1:0]    cu_rsp_valid_o,
    output xrsp_t               cu_rsp_o [NumCu]
);

endmodule
