module rz_l2_bank
  import rz_pkg::*;
#(
    parameter rz_cfg_t Cfg = RzDefaultCfg,
    parameter int unsigned BankIndex = 0,
    parameter type xreq_t = rz_xreq_t,
    parameter type xrsp_t = rz_xrsp_t,
    parameter type mem_rd_t = rz_mem_rd_t,
    parameter type mem_fill_t = rz_mem_fill_t,
    parameter type mem_wb_t = rz_mem_wb_t,
    localparam int unsigned NumCu = Cfg.num_cu
) (
    input  logic             clk_i,
    input  logic             rst_ni,

    // Request network
    input  logic             xreq_valid_i,
    output logic             xreq_ready_o,
    input  xreq_t            xreq_i,
    input  rz_lane_e         xreq_lane_i,
    output logic             xreq_done_valid_o,
    output logic [CuIdW-1:0] xreq_done_cu_o,
    output rz_lane_e         xreq_done_lane_o,
    output logic             xreq_done_retry_o,

    // Response network
    output logic             xrsp_valid_o,
    output xrsp_t            xrsp_o,
    output logic [CuIdW-1:0] xrsp_cu_o,
    output rz_lane_e         xrsp_lane_o,
    input  logic [NumCu-1:0] xrsp_credit_normal_i,
    input  logic [NumCu-1:0] xrsp_credit_reserved_i,

    // Memory port
    output logic             mem_rd_valid_o,
    input  logic             mem_rd_ready_i,
    output mem_rd_t          mem_rd_o,
    input  logic             mem_fill_valid_i,
    input  mem_fill_t        mem_fill_i,
    output logic             mem_wb_valid_o,
    input  logic             mem_wb_ready_i,
    output mem_wb_t          mem_wb_o,
    output logic             mem_drain_req_o,
    input  logic             mem_drain_done_i,

    // Error report
    output logic             err_valid_o,
    output logic [AddrW-1:0] err_addr_o,
    output logic [CuIdW-1:0] err_cu_o
);

endmodule
