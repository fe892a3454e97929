[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 13

[engines]
prove: abc pdr
bmc: abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS rz_pkg.sv rz_l2_pkg.sv rz_fifo.sv rz_rr_arb.sv rz_ram_1r1w.sv rz_l2_mshr.sv rz_l2_mshr_props.sv rz_l2_mshr_formal.sv --top rz_l2_mshr_formal
prep -top rz_l2_mshr_formal
memory_map

[files]
rz_pkg.sv build/formal/rz_pkg_mshr4.sv
rtl/l2/rz_l2_pkg.sv
rtl/common/rz_fifo.sv
rtl/common/rz_rr_arb.sv
rtl/common/rz_ram_1r1w.sv
rtl/l2/rz_l2_mshr.sv
dv/formal/rz_l2_mshr_props.sv
dv/formal/rz_l2_mshr_formal.sv
