rtl/top/hyd_llc.sv
