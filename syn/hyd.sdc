# Hydroid last-level cache: one 400 MHz clock for the cache, its AXI4 ports and APB.
# ASAP7 libraries time in picoseconds.

set clock_period 2500
create_clock -name core_clock -period $clock_period [get_ports clk_i]

# Port budgets
# The requesters, the memory controller and the APB bridge launch and capture on
# the same clock. We leave 40% of the period outside the block on every port: the
# far flop's clock-to-output and wires on inputs, the far flop's setup and wires on
# outputs. The minimum delays are a short path from a flop next to the port
# (50 ps clock-to-output on inputs) and the hold time of the far flop (25 ps on
# outputs, hence the negative delay).
set port_share 0.4
set input_max [expr {$port_share * $clock_period}]
set input_min 50
set output_max [expr {$port_share * $clock_period}]
set output_min -25

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock core_clock $data_inputs
set_input_delay -min $input_min -clock core_clock $data_inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]

# Asynchronous inputs
# At the top, rst_ni asserts asynchronously and is released through the reset
# synchronizer, and power_fail_i enters through a two-flop synchronizer, so neither
# port has a same-cycle path to time. The units laid out on their own receive both
# behind these synchronizers. The registers' power_fail_i is then a flop output
# and stays timed. A unit's rst_ni stays cut, because the release from the one
# synchronizer to every flop of the cache runs through the top's reset tree, which
# no unit layout holds. Only the top has the memory ports' response inputs.
set_false_path -from [get_ports rst_ni]
if {[llength [get_ports -quiet mem_axi_rsp_i*]] > 0} {
  set_false_path -from [get_ports power_fail_i]
}
