// rz_scc_build with every array port packed, so that the netlist's flat
// ports have a fixed bit order: element i of a port sits at [i*W +: W]. The
// AXI and APB handshakes are copied to ports of their own for testbenches
// that cannot read the package's structs.
module rz_gls_build
  import rz_pkg::*;
#(
    parameter int unsigned NumCu = 2,
    parameter int unsigned NumBanks = 1,
    parameter int unsigned DetEntries = 64,
    localparam rz_cfg_t Cfg = '{
        num_cu: NumCu,
        num_banks: NumBanks,
        det_entries: DetEntries,
        sync_slots: 4,
        xbar_depth: 2,
        wbq_depth: 16,
        addr_w: AddrW
    },
    localparam int unsigned NumPorts = rz_num_ports(Cfg)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic        [   NumCu-1:0]     cu_req_valid_i,
    output logic        [   NumCu-1:0]     cu_req_ready_o,
    input  rz_cu_req_t  [   NumCu-1:0]     cu_req_i,
    output logic        [   NumCu-1:0]     cu_rsp_valid_o,
    output rz_cu_rsp_t  [   NumCu-1:0]     cu_rsp_o,
    output rz_axi_req_t [NumPorts-1:0]     axi_req_o,
    input  rz_axi_rsp_t [NumPorts-1:0]     axi_rsp_i,
    input  rz_apb_req_t                    apb_req_i,
    output rz_apb_rsp_t                    apb_rsp_o,
    output logic                           irq_o,
    output logic        [NumPorts*5-1:0]   axi_control_o,
    output logic        [           1:0]   apb_control_o
);

  rz_cu_req_t  cu_req [NumCu];
  rz_cu_rsp_t  cu_rsp [NumCu];
  rz_axi_req_t axi_req[NumPorts];
  rz_axi_rsp_t axi_rsp[NumPorts];

  for (genvar cu = 0; cu < NumCu; cu++) begin : g_cu
    assign cu_req[cu]   = cu_req_i[cu];
    assign cu_rsp_o[cu] = cu_rsp[cu];
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    assign axi_req_o[port] = axi_req[port];
    assign axi_rsp[port]   = axi_rsp_i[port];
    assign axi_control_o[port*5+:5] = {
      axi_req[port].aw_valid,
      axi_req[port].w_valid,
      axi_req[port].b_ready,
      axi_req[port].ar_valid,
      axi_req[port].r_ready
    };
  end

  assign apb_control_o = {apb_rsp_o.pready, apb_rsp_o.pslverr};

  rz_scc_build #(
      .NumCu     (NumCu),
      .NumBanks  (NumBanks),
      .DetEntries(DetEntries)
  ) u_build (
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
