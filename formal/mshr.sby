[options]
mode bmc
depth 11
timeout 1200

[engines]
abc bmc3

[script]
read_slang -DFORMAL -DSYNTHESIS -G Mshrs=4 -G WbbEntries=4 hyd_pkg.sv hyd_fifo.sv hyd_rr_arb.sv hyd_ram_1r1w_low.sv hyd_slice_pkg.sv hyd_mshr_line_buf.sv hyd_mshr_file.sv hyd_wbb.sv hyd_mshr_prop.sv --top hyd_mshr_prop
prep -top hyd_mshr_prop
memory_map

[files]
../rtl/common/hyd_pkg.sv
../rtl/common/hyd_fifo.sv
../rtl/common/hyd_rr_arb.sv
../rtl/slice/hyd_slice_pkg.sv
../rtl/slice/hyd_mshr_line_buf.sv
../rtl/slice/hyd_mshr_file.sv
../rtl/slice/hyd_wbb.sv
hyd_ram_1r1w_low.sv
hyd_mshr_prop.sv
