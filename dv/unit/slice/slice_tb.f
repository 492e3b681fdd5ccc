-f rtl/common/common.f
-f rtl/slice/slice.f
+incdir+dv/unit/slice
dv/unit/slice/slice_tb_if.sv
dv/unit/slice/slice_tb_pkg.sv
dv/unit/slice/slice_tb.sv
