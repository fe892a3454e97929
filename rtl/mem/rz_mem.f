rtl/mem/rz_mem_owt.sv
rtl/mem/rz_mem_wbq.sv
rtl/mem/rz_mem_rd.sv
rtl/mem/rz_mem_in_buf.sv
rtl/mem/rz_mem_port.sv
