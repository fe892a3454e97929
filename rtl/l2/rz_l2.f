rtl/l2/rz_l2_bank.sv
