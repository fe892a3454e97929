rtl/common/rz_pkg.sv
rtl/common/rz_fifo.sv
rtl/common/rz_rr_arb.sv
rtl/common/rz_ram_sp.sv
rtl/common/rz_ram_1r1w.sv
rtl/common/rz_reset_sync.sv
rtl/common/rz_plru_tree.sv
-f rtl/l1/rz_l1.f
-f rtl/xbar/rz_xbar.f
-f rtl/det/rz_det.f
-f rtl/l2/rz_l2.f
-f rtl/mem/rz_mem.f
-f rtl/ctrl/rz_ctrl.f
rtl/top/rz_scc.sv
rtl/top/rz_scc_build.sv
