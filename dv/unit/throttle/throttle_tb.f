rtl/common/hyd_pkg.sv
rtl/slice/hyd_slice_pkg.sv
-f rtl/slice/throttle.f
dv/unit/throttle/throttle_tb_pkg.sv
dv/unit/throttle/part_counters_bench.sv
dv/unit/throttle/dirty_vec_bench.sv
dv/unit/throttle/way_alloc_bench.sv
dv/unit/throttle/maint_ctrl_bench.sv
dv/unit/throttle/throttle_tb.sv
