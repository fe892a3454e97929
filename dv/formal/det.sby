[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 18

[engines]
prove: abc pdr
bmc: abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS rz_pkg.sv rz_ram_1r1w.sv rz_det_pkg.sv rz_det_promo.sv rz_scope_detector.sv rz_det_props.sv rz_det_formal.sv --top rz_det_formal
prep -top rz_det_formal
memory_map

[files]
rtl/common/rz_pkg.sv
rtl/common/rz_ram_1r1w.sv
rtl/det/rz_det_pkg.sv
rtl/det/rz_det_promo.sv
rtl/det/rz_scope_detector.sv
dv/formal/rz_det_props.sv
dv/formal/rz_det_formal.sv
