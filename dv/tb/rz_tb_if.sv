// Testbench view of the rz_scc ports
interface rz_tb_if (
    input logic clk
);
  import rz_pkg::*;
  import rz_tb_cfg_pkg::*;

  logic             rst_n;

  logic [NumCu-1:0] cu_req_valid;
  logic [NumCu-1:0] cu_req_ready;
  rz_cu_req_t       cu_req       [NumCu];
  logic [NumCu-1:0] cu_rsp_valid;
  rz_cu_rsp_t       cu_rsp       [NumCu];

  rz_axi_req_t      axi_req      [NumPorts];
  rz_axi_rsp_t      axi_rsp      [NumPorts];

  rz_apb_req_t      apb_req;
  rz_apb_rsp_t      apb_rsp;
  logic             irq;

endinterface
