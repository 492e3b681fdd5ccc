[tasks]
depth2
depth3

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
depth2: read_slang -DFORMAL -DSYNTHESIS -G Depth=2 hyd_fifo.sv hyd_fifo_prop.sv --top hyd_fifo_prop
depth3: read_slang -DFORMAL -DSYNTHESIS -G Depth=3 hyd_fifo.sv hyd_fifo_prop.sv --top hyd_fifo_prop
prep -top hyd_fifo_prop
memory_map

[files]
../rtl/common/hyd_fifo.sv
hyd_fifo_prop.sv
