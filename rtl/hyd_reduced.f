-f rtl/common/common.f
-f rtl/regs/regs.f
-f rtl/port/port.f
-f rtl/xbar/xbar.f
-f rtl/slice/slice.f
-f rtl/mem/mem.f
-f rtl/top/top.f
rtl/top/hyd_llc_reduced.sv
