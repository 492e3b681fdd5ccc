-f rtl/common/common.f
-f rtl/port/port.f
dv/unit/port/port_if.sv
dv/unit/port/port_tb_pkg.sv
dv/unit/port/port_tb.sv
