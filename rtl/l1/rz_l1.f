rtl/l1/rz_l1.sv
