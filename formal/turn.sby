[tasks]
four
eight

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
four: read_slang -DFORMAL -DSYNTHESIS -G Slots=4 hyd_port_turn.sv hyd_turn_prop.sv --top hyd_turn_prop
eight: read_slang -DFORMAL -DSYNTHESIS -G Slots=8 hyd_port_turn.sv hyd_turn_prop.sv --top hyd_turn_prop
prep -top hyd_turn_prop

[files]
../rtl/port/hyd_port_turn.sv
hyd_turn_prop.sv
