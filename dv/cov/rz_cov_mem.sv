// Cover points of the memory port

module rz_cov_mem_port (
    input logic clk_i,
    input logic rst_ni,
    input logic read,
    input logic read_slverr,
    input logic read_decerr,
    input logic write,
    input logic write_slverr,
    input logic write_decerr
);
  mem_read_slverr_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      read && read_slverr);
  mem_read_decerr_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      read && read_decerr);
  mem_write_slverr_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      write && write_slverr);
  mem_write_decerr_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      write && write_decerr);
endmodule

module rz_cov_mem_owt #(
    parameter int unsigned Depth = 128,
    parameter int unsigned CountW = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [CountW-1:0] count
);
  mem_owt_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) 32'(count) == Depth);
  mem_owt_reset_busy_c :
  cover property (@(posedge clk_i) (count != '0) ##1 !rst_ni);
endmodule

module rz_cov_mem_wbq #(
    parameter int unsigned Depth = 16,
    parameter int unsigned CountW = 5
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [CountW-1:0] count
);
  mem_wbq_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) 32'(count) == Depth);
  mem_wbq_reset_busy_c :
  cover property (@(posedge clk_i) (count != '0) ##1 !rst_ni);
endmodule

bind rz_mem_port rz_cov_mem_port u_cov_mem_port (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .read        (axi_rsp_i.r_valid && axi_req_o.r_ready),
    .read_slverr (axi_rsp_i.r.resp == AxiRespSlverr),
    .read_decerr (axi_rsp_i.r.resp == AxiRespDecerr),
    .write       (axi_rsp_i.b_valid && axi_req_o.b_ready),
    .write_slverr(axi_rsp_i.b.resp == AxiRespSlverr),
    .write_decerr(axi_rsp_i.b.resp == AxiRespDecerr)
);

bind rz_mem_owt rz_cov_mem_owt #(
    .Depth (Depth),
    .CountW(CountW)
) u_cov_mem_owt (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .count (total_count_q)
);

bind rz_mem_wbq rz_cov_mem_wbq #(
    .Depth (Depth),
    .CountW(CountW)
) u_cov_mem_wbq (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .count (count_q)
);
