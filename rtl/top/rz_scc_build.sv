// rz_scc with the configuration as plain integer parameters, for tools
// that set parameters from the command line
module rz_scc_build
  import rz_pkg::*;
#(
    parameter int unsigned NumCu = 16,
    parameter int unsigned NumBanks = 8,
    parameter int unsigned DetEntries = 256,
    parameter int unsigned SyncSlots = 4,
    parameter int unsigned XbarDepth = RzDefaultCfg.xbar_depth,
    parameter int unsigned WbqDepth = 16,
    localparam rz_cfg_t Cfg = '{
        num_cu: NumCu,
        num_banks: NumBanks,
        det_entries: DetEntries,
        sync_slots: SyncSlots,
        xbar_depth: XbarDepth,
        wbq_depth: WbqDepth,
        addr_w: AddrW
    },
    localparam int unsigned NumPorts = rz_num_ports(Cfg)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [NumCu-1:0] cu_req_valid_i,
    output logic [NumCu-1:0] cu_req_ready_o,
    input  rz_cu_req_t       cu_req_i       [NumCu],
    output logic [NumCu-1:0] cu_rsp_valid_o,
    output rz_cu_rsp_t       cu_rsp_o       [NumCu],
    output rz_axi_req_t      axi_req_o      [NumPorts],
    input  rz_axi_rsp_t      axi_rsp_i      [NumPorts],
    input  rz_apb_req_t      apb_req_i,
    output rz_apb_rsp_t      apb_rsp_o,
    output logic             irq_o
);

  rz_scc #(
      .Cfg(Cfg)
  ) u_scc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cu_req_valid_i(cu_req_valid_i),
      .cu_req_ready_o(cu_req_ready_o),
      .cu_req_i      (cu_req_i),
      .cu_rsp_valid_o(cu_rsp_valid_o),
      .cu_rsp_o      (cu_rsp_o),
      .axi_req_o     (axi_req_o),
      .axi_rsp_i     (axi_rsp_i),
      .apb_req_i     (apb_req_i),
      .apb_rsp_o     (apb_rsp_o),
      .irq_o         (irq_o)
  );

endmodule
