[options]
mode prove
depth 4
timeout 1200

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS hyd_pkg.sv hyd_fifo.sv hyd_rr_arb.sv hyd_mem_err_queue.sv hyd_mem_fill_issue.sv hyd_mem_port.sv hyd_mem_hold_prop.sv --top hyd_mem_hold_prop
prep -top hyd_mem_hold_prop
memory_map

[files]
../rtl/common/hyd_pkg.sv
../rtl/common/hyd_fifo.sv
../rtl/common/hyd_rr_arb.sv
../rtl/mem/hyd_mem_err_queue.sv
../rtl/mem/hyd_mem_fill_issue.sv
../rtl/mem/hyd_mem_port.sv
hyd_mem_hold_prop.sv
