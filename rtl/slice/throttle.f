rtl/slice/hyd_part_counters.sv
rtl/slice/hyd_dirty_vec.sv
rtl/slice/hyd_way_alloc.sv
rtl/slice/hyd_maint_ctrl.sv
