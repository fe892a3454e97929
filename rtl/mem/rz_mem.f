rtl/mem/rz_mem_port.sv
