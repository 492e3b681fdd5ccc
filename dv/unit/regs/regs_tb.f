rtl/common/hyd_pkg.sv
-f rtl/regs/regs.f
dv/unit/regs/regs_tb_if.sv
dv/unit/regs/regs_tb_pkg.sv
dv/unit/regs/regs_tb.sv
