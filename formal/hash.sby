[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL hyd_pkg.sv hyd_hash_prop.sv --top hyd_hash_prop
prep -top hyd_hash_prop

[files]
../rtl/common/hyd_pkg.sv
hyd_hash_prop.sv
