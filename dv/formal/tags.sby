[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 12

[engines]
prove: abc pdr
bmc: abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS rz_pkg.sv rz_l2_pkg.sv rz_ram_sp.sv rz_plru_tree.sv rz_l2_tags.sv rz_l2_tags_props.sv rz_l2_tags_formal.sv --top rz_l2_tags_formal
prep -top rz_l2_tags_formal
memory_map

[files]
rtl/common/rz_pkg.sv
rz_l2_pkg.sv build/formal/rz_l2_pkg_small.sv
rtl/common/rz_ram_sp.sv
rtl/common/rz_plru_tree.sv
rtl/l2/rz_l2_tags.sv
dv/formal/rz_l2_tags_props.sv
dv/formal/rz_l2_tags_formal.sv
