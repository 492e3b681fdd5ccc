[options]
mode bmc
depth 9
timeout 1200

[engines]
abc bmc3

[script]
read_slang -DFORMAL -DSYNTHESIS -DHYD_RAM_LOW_PER_BEAT -G Entries=4 hyd_pkg.sv hyd_fifo.sv hyd_ram_1r1w_low.sv hyd_port_turn.sv hyd_port_rob.sv hyd_rob_prop.sv --top hyd_rob_prop
prep -top hyd_rob_prop
memory_map

[files]
../rtl/common/hyd_pkg.sv
../rtl/common/hyd_fifo.sv
../rtl/port/hyd_port_turn.sv
../rtl/port/hyd_port_rob.sv
hyd_ram_1r1w_low.sv
hyd_rob_prop.sv
