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
read_slang -D FORMAL -D SYNTHESIS rz_pkg.sv rz_fifo.sv rz_rr_arb.sv rz_ram_1r1w.sv rz_mem_owt.sv rz_mem_rd.sv rz_mem_wbq.sv rz_mem_in_buf.sv rz_mem_port.sv rz_mem_props.sv rz_mem_formal.sv --top rz_mem_formal
prep -top rz_mem_formal
memory_map

[files]
rtl/common/rz_pkg.sv
rtl/common/rz_fifo.sv
rtl/common/rz_rr_arb.sv
rtl/common/rz_ram_1r1w.sv
rtl/mem/rz_mem_owt.sv
rtl/mem/rz_mem_rd.sv
rtl/mem/rz_mem_wbq.sv
rtl/mem/rz_mem_in_buf.sv
rtl/mem/rz_mem_port.sv
dv/formal/rz_mem_props.sv
dv/formal/rz_mem_formal.sv
