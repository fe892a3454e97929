// Stands in for rz_scc in the testbench and holds the netlist of
// rz_gls_build, whose build must match Cfg.
module rz_scc
  import rz_pkg::*;
#(
    parameter rz_cfg_t Cfg = RzDefaultCfg,
    parameter type cu_req_t = rz_cu_req_t,
    parameter type cu_rsp_t = rz_cu_rsp_t,
    parameter type axi_req_t = rz_axi_req_t,
    parameter type axi_rsp_t = rz_axi_rsp_t,
    parameter type apb_req_t = rz_apb_req_t,
    parameter type apb_rsp_t = rz_apb_rsp_t,
    localparam int unsigned NumCu = Cfg.num_cu,
    localparam int unsigned NumPorts = rz_num_ports(Cfg)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [NumCu-1:0] cu_req_valid_i,
    output logic [NumCu-1:0] cu_req_ready_o,
    input  cu_req_t          cu_req_i       [NumCu],
    output logic [NumCu-1:0] cu_rsp_valid_o,
    output cu_rsp_t          cu_rsp_o       [NumCu],
    output axi_req_t         axi_req_o      [NumPorts],
    input  axi_rsp_t         axi_rsp_i      [NumPorts],
    input  apb_req_t         apb_req_i,
    output apb_rsp_t         apb_rsp_o,
    output logic             irq_o
);

  cu_req_t  [   NumCu-1:0] cu_req;
  cu_rsp_t  [   NumCu-1:0] cu_rsp;
  axi_req_t [NumPorts-1:0] axi_req;
  axi_rsp_t [NumPorts-1:0] axi_rsp;

  for (genvar cu = 0; cu < NumCu; cu++) begin : g_cu
    assign cu_req[cu]   = cu_req_i[cu];
    assign cu_rsp_o[cu] = cu_rsp[cu];
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    assign axi_req_o[port] = axi_req[port];
    assign axi_rsp[port]   = axi_rsp_i[port];
  end

  rz_gls_build u_netlist (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cu_req_valid_i(cu_req_valid_i),
      .cu_req_ready_o(cu_req_ready_o),
      .cu_req_i      (cu_req),
      .cu_rsp_valid_o(cu_rsp_valid_o),
      .cu_rsp_o      (cu_rsp),
      .axi_req_o     (axi_req),
      .axi_rsp_i     (axi_rsp),
      .apb_req_i     (apb_req_i),
      .apb_rsp_o     (apb_rsp_o),
      .irq_o         (irq_o)
  );

endmodule
