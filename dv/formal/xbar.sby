[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 20

[engines]
prove: abc pdr
bmc: abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS rz_pkg.sv rz_rr_arb.sv rz_xbar_fifo.sv rz_xbar_xpoint.sv rz_xbar_req_bank.sv rz_xbar_rsp_cu.sv rz_xbar_req_net.sv rz_xbar_rsp_net.sv rz_xbar.sv rz_xbar_props.sv rz_xbar_formal.sv --top rz_xbar_formal
prep -top rz_xbar_formal

[files]
rtl/common/rz_pkg.sv
rtl/common/rz_rr_arb.sv
rtl/xbar/rz_xbar_fifo.sv
rtl/xbar/rz_xbar_xpoint.sv
rtl/xbar/rz_xbar_req_bank.sv
rtl/xbar/rz_xbar_rsp_cu.sv
rtl/xbar/rz_xbar_req_net.sv
rtl/xbar/rz_xbar_rsp_net.sv
rtl/xbar/rz_xbar.sv
dv/formal/rz_xbar_props.sv
dv/formal/rz_xbar_formal.sv
