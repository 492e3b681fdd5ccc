[tasks]
four
eight

[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
four: read_slang -DFORMAL -DSYNTHESIS -G Slots=4 hyd_port_turn.sv hyd_turn_prop.sv --top hyd_turn_prop
eight: read_slang -DFORMAL -DSYNTHESIS -G Slots=8 hyd_port_turn.sv hyd_turn_prop.sv --top hyd_turn_prop
prep -top hyd_turn_prop

[files]
../rtl/port/hyd_port_turn.sv
hyd_turn_prop.sv
