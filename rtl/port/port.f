rtl/port/hyd_port_window.sv
rtl/port/hyd_port_ar.sv
rtl/port/hyd_port_turn.sv
rtl/port/hyd_port_rob.sv
rtl/port/hyd_port_park.sv
rtl/port/hyd_port_wr.sv
rtl/port/hyd_port_bresp.sv
rtl/port/hyd_port.sv
