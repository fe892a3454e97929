module rz_mem_port
  import rz_pkg::*;
#(
    parameter rz_cfg_t Cfg = RzDefaultCfg,
    parameter int unsigned NumPortBanks = 2,
    parameter type axi_req_t = rz_axi_req_t,
    parameter type axi_rsp_t = rz_axi_rsp_t,
    parameter type mem_rd_t = rz_mem_rd_t,
    parameter type mem_fill_t = rz_mem_fill_t,
    parameter type mem_wb_t = rz_mem_wb_t
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,

    // Bank side
    input  logic [NumPortBanks-1:0] rd_valid_i,
    output logic [NumPortBanks-1:0] rd_ready_o,
    input  mem_rd_t                 rd_i       [NumPortBanks],
    output logic [NumPortBanks-1:0] fill_valid_o,
    output mem_fill_t               fill_o     [NumPortBanks],
    input  logic [NumPortBanks-1:0] wb_valid_i,
    output logic [NumPortBanks-1:0] wb_ready_o,
    input  mem_wb_t                 wb_i       [NumPortBanks],
    input  logic [NumPortBanks-1:0] drain_req_i,
    output logic [NumPortBanks-1:0] drain_done_o,

    // AXI4 master
    output axi_req_t                axi_req_o,
    input  axi_rsp_t                axi_rsp_i,

    // Error report
    output logic                    rd_err_valid_o,
    output logic [AddrW-1:0]        rd_err_addr_o,
    output logic                    wr_err_valid_o,
    output logic [AddrW-1:0]        wr_err_addr_o
);

endmodule
