[tasks]
four
five
turn

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
four: read_slang -DFORMAL -DSYNTHESIS -G N=4 -G AgeLimit=3 hyd_rr_arb.sv hyd_rr_arb_prop.sv --top hyd_rr_arb_prop
five: read_slang -DFORMAL -DSYNTHESIS -G N=5 -G AgeLimit=6 hyd_rr_arb.sv hyd_rr_arb_prop.sv --top hyd_rr_arb_prop
turn: read_slang -DFORMAL -DSYNTHESIS -G N=5 -G AgeLimit=4 -G UrgentInTurn=1 hyd_rr_arb.sv hyd_rr_arb_prop.sv --top hyd_rr_arb_prop
prep -top hyd_rr_arb_prop

[files]
../rtl/common/hyd_rr_arb.sv
hyd_rr_arb_prop.sv
