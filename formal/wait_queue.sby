[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS hyd_pkg.sv hyd_macro_pkg.sv hyd_ram_1r1w.sv hyd_slice_pkg.sv hyd_wait_queue.sv hyd_wait_queue_prop.sv --top hyd_wait_queue_prop
prep -top hyd_wait_queue_prop
memory_map

[files]
../rtl/common/hyd_pkg.sv
../rtl/common/hyd_macro_pkg.sv
../rtl/common/hyd_ram_1r1w.sv
../rtl/slice/hyd_slice_pkg.sv
../rtl/slice/hyd_wait_queue.sv
hyd_wait_queue_prop.sv
