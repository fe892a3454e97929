rtl/common/rz_pkg.sv
rtl/common/rz_fifo.sv
rtl/common/rz_rr_arb.sv
rtl/common/rz_ram_sp.sv
rtl/common/rz_ram_1r1w.sv
rtl/common/rz_reset_sync.sv
rtl/common/rz_plru_tree.sv
rtl/l1/rz_l1.sv
rtl/xbar/rz_xbar.sv
rtl/l2/rz_l2_bank.sv
rtl/mem/rz_mem_port.sv
rtl/ctrl/rz_ctrl.sv
rtl/top/rz_scc.sv
