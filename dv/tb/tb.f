--timescale 1ns/1ps
+incdir+dv/tb
+incdir+dv/tests
dv/tb/hyd_tb_if.sv
dv/tb/hyd_perf_probe.sv
dv/tb/hyd_tb_pkg.sv
dv/tb/hyd_tb.sv
dv/tb/hyd_cover_top.sv
dv/tb/hyd_cover_port.sv
dv/tb/hyd_cover_bank_issue.sv
dv/tb/hyd_cover_req_buf.sv
dv/tb/hyd_cover_wait_queue.sv
dv/tb/hyd_cover_tag_pipe.sv
dv/tb/hyd_cover_slice.sv
dv/tb/hyd_cover_mem.sv
