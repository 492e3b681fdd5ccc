-f rtl/common/common.f
rtl/slice/hyd_slice_pkg.sv
rtl/slice/hyd_tag_arrays.sv
dv/unit/arrays/arrays_tb_pkg.sv
dv/unit/arrays/data_sub_bank_bench.sv
dv/unit/arrays/tag_sub_bank_bench.sv
dv/unit/arrays/arrays_tb.sv
