rtl/ctrl/rz_ctrl.sv
