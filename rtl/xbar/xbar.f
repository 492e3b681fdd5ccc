rtl/xbar/hyd_xbar.sv
rtl/xbar/hyd_rsp_return.sv
