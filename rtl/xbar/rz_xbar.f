rtl/xbar/rz_xbar_fifo.sv
rtl/xbar/rz_xbar_xpoint.sv
rtl/xbar/rz_xbar_req_bank.sv
rtl/xbar/rz_xbar_rsp_cu.sv
rtl/xbar/rz_xbar_req_net.sv
rtl/xbar/rz_xbar_rsp_net.sv
rtl/xbar/rz_xbar.sv
