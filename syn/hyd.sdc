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
# port has a same-cycle path to time. The synchronizers are laid out as units of
# their own, whose inputs (rst_ni of hyd_rst_sync, d_i of hyd_sync) are these
# asynchronous pins. Every other unit receives both behind the synchronizers, and
# the registers' power_fail_i is then a flop output and stays timed. Only the top
# has the memory ports' response inputs.
set top [expr {[llength [get_ports -quiet mem_axi_rsp_i*]] > 0}]
set reset_synchronizer [expr {[llength [get_ports -quiet rst_no]] > 0}]
set power_fail_synchronizer [expr {[llength [get_ports -quiet d_i]] > 0}]

if {$top || $reset_synchronizer} {
  set_false_path -from [get_ports rst_ni]
}
if {$top} {
  set_false_path -from [get_ports power_fail_i]
}
if {$power_fail_synchronizer} {
  set_false_path -from [get_ports d_i]
}

# Reset release
# The second flop of the reset synchronizer releases every flop of the cache
# through the top's reset tree, and the recovery and removal checks at the flops'
# reset pins time it. We split the cycle three ways: 250 ps from that flop's clock
# to the synchronizer's output pin, 1,000 ps for the top's tree (40%, the share a
# data port leaves outside a unit, because the tree must reach every unit from one
# flop), and the remaining 1,250 ps for the unit's own tree and the recovery time.
# The earliest release is timed like the data ports (50 ps in, 25 ps hold out).
set reset_launch 250
set reset_tree 1000
set reset_input_max [expr {$reset_launch + $reset_tree}]
set reset_output_max [expr {$clock_period - $reset_launch}]

if {!$top && !$reset_synchronizer && [llength [get_ports -quiet rst_ni]] > 0} {
  set_input_delay -max $reset_input_max -clock core_clock [get_ports rst_ni]
  set_input_delay -min $input_min -clock core_clock [get_ports rst_ni]

  # Assertion clears every flop at once and is held for many cycles, so the
  # falling edge has nothing to meet.
  set_false_path -fall_from [get_ports rst_ni]
}
if {$reset_synchronizer} {
  set_output_delay -max $reset_output_max -clock core_clock [get_ports rst_no]
  set_output_delay -min $output_min -clock core_clock [get_ports rst_no]
}
