module rz_ctrl
  import rz_pkg::*;
#(
    parameter rz_cfg_t Cfg = RzDefaultCfg,
    parameter type apb_req_t = rz_apb_req_t,
    parameter type apb_rsp_t = rz_apb_rsp_t,
    localparam int unsigned NumBanks = Cfg.num_banks,
    localparam int unsigned NumPorts = rz_num_ports(Cfg)
) (
    input  logic                clk_i,
    input  logic                rst_ni,

    // APB4 slave
    input  apb_req_t            apb_req_i,
    output apb_rsp_t            apb_rsp_o,
    output logic                irq_o,

    // Configuration
    output logic [4:0]          cfg_wcb_high_water_o,
    output logic [15:0]         cfg_wcb_age_limit_o,

    // Error sources
    input  logic [NumPorts-1:0] port_rd_err_valid_i,
    input  logic [AddrW-1:0]    port_rd_err_addr_i [NumPorts],
    input  logic [NumPorts-1:0] port_wr_err_valid_i,
    input  logic [AddrW-1:0]    port_wr_err_addr_i [NumPorts],
    input  logic [NumBanks-1:0] bank_err_valid_i,
    input  logic [AddrW-1:0]    bank_err_addr_i [NumBanks],
    input  logic [CuIdW-1:0]    bank_err_cu_i   [NumBanks]
);

endmodule
