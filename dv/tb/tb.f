--timescale 1ns/1ps
+incdir+dv/tb
+incdir+dv/tests
dv/tb/hyd_tb_if.sv
dv/tb/hyd_perf_probe.sv
dv/tb/hyd_tb_pkg.sv
dv/tb/hyd_tb.sv
