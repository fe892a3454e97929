[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS rz_pkg.sv rz_l2_pkg.sv rz_ram_sp.sv rz_plru_tree.sv rz_l2_tags.sv rz_l2_tag_stage.sv rz_l2_decide.sv rz_l2_walk.sv rz_l2_walk_formal.sv --top rz_l2_walk_formal
prep -top rz_l2_walk_formal
memory_map

[files]
rtl/common/rz_pkg.sv
rz_l2_pkg.sv build/formal/rz_l2_pkg_small.sv
rtl/common/rz_ram_sp.sv
rtl/common/rz_plru_tree.sv
rtl/l2/rz_l2_tags.sv
rtl/l2/rz_l2_tag_stage.sv
rtl/l2/rz_l2_decide.sv
rtl/l2/rz_l2_walk.sv
dv/formal/rz_l2_walk_formal.sv
