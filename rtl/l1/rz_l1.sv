module rz_l1
  import rz_pkg::*;
#(
    parameter rz_cfg_t Cfg = RzDefaultCfg,
    parameter type cu_req_t = rz_cu_req_t,
    parameter type cu_rsp_t = rz_cu_rsp_t,
    parameter type xreq_t = rz_xreq_t,
    parameter type xrsp_t = rz_xrsp_t,
    localparam int unsigned NumBanks = Cfg.num_banks,
    localparam int unsigned BankW = rz_clog2(Cfg.num_banks)
) (
    input  logic                clk_i,
    input  logic                rst_ni,

    // CU port
    input  logic                cu_req_valid_i,
    output logic                cu_req_ready_o,
    input  cu_req_t             cu_req_i,
    output logic                cu_rsp_valid_o,
    output cu_rsp_t             cu_rsp_o,

    // Request network
    output logic                xreq_valid_o,
    output xreq_t               xreq_o,
    output logic [BankW-1:0]    xreq_bank_o,
    output rz_lane_e            xreq_lane_o,
    input  logic [NumBanks-1:0] xreq_credit_normal_i,
    input  logic [NumBanks-1:0] xreq_credit_reserved_i,

    // Response network
    input  logic                xrsp_valid_i,
    input  xrsp_t               xrsp_i,

    // Control
    input  logic [4:0]          cfg_wcb_high_water_i,
    input  logic [15:0]         cfg_wcb_age_limit_i,
    input  logic                flush_req_i,
    output logic                flush_done_o,
    input  logic                inval_req_i
);

endmodule
