rtl/regs/hyd_regs_pkg.sv
rtl/regs/hyd_regs_counter.sv
rtl/regs/hyd_regs_counters.sv
rtl/regs/hyd_regs_errors.sv
rtl/regs/hyd_regs_parts.sv
rtl/regs/hyd_regs_windows.sv
rtl/regs/hyd_regs_ports.sv
rtl/regs/hyd_regs_maint_cmd.sv
rtl/regs/hyd_regs_maint.sv
rtl/regs/hyd_regs.sv
