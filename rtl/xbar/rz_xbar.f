rtl/xbar/rz_xbar.sv
