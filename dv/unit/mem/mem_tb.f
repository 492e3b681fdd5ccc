-f rtl/common/common.f
-f rtl/mem/mem.f
dv/unit/mem/mem_tb_pkg.sv
dv/unit/mem/mem_tb.sv
