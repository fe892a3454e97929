dv/tb/rz_tb_cfg_pkg.sv
dv/tb/rz_tb_miss_pkg.sv
dv/tb/rz_tb_if.sv
dv/tb/rz_tb_pkg.sv
dv/tb/rz_tb_miss_mon.sv
dv/tb/rz_tb_axi_check.sv
dv/tb/rz_tb_top.sv
