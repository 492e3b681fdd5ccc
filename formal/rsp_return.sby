[options]
mode prove
depth 10
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS hyd_pkg.sv hyd_rr_arb.sv hyd_rsp_return.sv hyd_rsp_return_prop.sv --top hyd_rsp_return_prop -G NumReqPorts=1
prep -top hyd_rsp_return_prop

[files]
../rtl/common/hyd_pkg.sv
../rtl/common/hyd_rr_arb.sv
../rtl/xbar/hyd_rsp_return.sv
hyd_rsp_return_prop.sv
