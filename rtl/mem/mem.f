rtl/mem/hyd_mem_err_queue.sv
rtl/mem/hyd_mem_fill_issue.sv
rtl/mem/hyd_mem_port.sv
