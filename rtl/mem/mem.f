rtl/mem/hyd_mem_port.sv
