[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS hyd_pkg.sv hyd_xbar.sv hyd_xbar_prop.sv --top hyd_xbar_prop
prep -top hyd_xbar_prop

[files]
../rtl/common/hyd_pkg.sv
../rtl/xbar/hyd_xbar.sv
hyd_xbar_prop.sv
