rtl/det/rz_det_pkg.sv
rtl/det/rz_det_promo.sv
rtl/det/rz_scope_detector.sv
