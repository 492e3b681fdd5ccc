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

# Interfaces between units
# Each unit is laid out alone with this file, and the top, which only wires the
# units together, is not laid out. Where an output comes straight from a flop, we
# split the period between the driving unit, the route between the two pins and
# the receiving unit. Counted from the driving flop's clock, the output reaches
# the driver's pin by 175 ps (the flop, its inverter and the output buffer), the
# route and its repeaters take the next 600 ps, and the receiving input is due
# 775 ps after the driving flop's clock.
#
# Port delays count from the edge at the unit's clk_i, which the top brings to
# every unit at the same time, while the driving flop is clocked at the end of
# the driver's own tree. Both sides of an interface are therefore moved by an
# allowance for the driving unit's tree, and the receiving flops sit at the end
# of the receiver's own tree, which adds to the time the receiver keeps.
set flop_output 150      ;# ASAP7 flop with asynchronous reset and its inverter, slow corner
set output_stage 25      ;# the output buffer in front of the driver's pin
set wire_share 0.25      ;# the route between the pins and the output buffer
set fast_flop 30         ;# ASAP7 flop at the fast corner with the least load

# Clock tree of each driving unit, as laid out
# The late figure covers the latest register clock at the slow corner, and the
# early figure the earliest one at the fast corner, rounded down to 10 ps, of
# the layouts before the tree's skew was bounded. The crossbar (252 ps), the
# response return (239 ps), the registers (200 ps), the memory port (156 ps) and
# the power-fail synchronizer (21 ps) share one late allowance of 300 ps. The
# slice's tree reached 653 ps in one layout and 480 ps in another, so it gets
# 700 ps. For the slice's fill requests the output is then due at 875 ps and the
# memory port's input at 1,475 ps, which leaves the memory port 1,025 ps and its
# own tree for its input logic and setup.
# At the fast corner the earliest register clocks were 133 ps in the crossbar,
# 123 ps in the response return, 94 ps in the registers, 69 ps in the memory
# port, 9 ps in the power-fail synchronizer and 125 ps in the slice. With the
# skew bounded the crossbar, the response return and the registers come in
# earlier (118, 104 and 81 ps). Each of them still holds its split outputs until
# the earliest arrival, because its own hold check at those outputs times it.
array set tree_late {
  xbar 300
  rsp 300
  regs 300
  power_fail_sync 300
  mem 300
  slice 700
}
array set tree_early {
  xbar 130
  rsp 120
  regs 90
  power_fail_sync 0
  mem 60
  slice 120
}

# Only the full build tops have the memory ports' response inputs
set top [expr {[llength [get_ports -quiet mem_axi_rsp_i*]] > 0}]

# Applies the split to whichever side of the interface this unit holds. The full
# build tops hold neither side. The earliest arrival is one instant on both
# sides, the driving unit's earliest register clock at the fast corner and a fast
# flop. The driver holds its output until then, and the receiver counts on it for
# hold at both corners, because every delay is longer at the slow one.
proc split_interface {driver outputs inputs} {
  global top clock_period tree_late tree_early flop_output output_stage wire_share fast_flop
  if {$top} {
    return
  }
  set output_due [expr {$tree_late($driver) + $flop_output + $output_stage}]
  set output_max [expr {$clock_period - $output_due}]
  set input_max [expr {$tree_late($driver) + $flop_output + $wire_share * $clock_period}]
  set earliest [expr {$tree_early($driver) + $fast_flop}]
  foreach pattern $outputs {
    set ports [get_ports -quiet $pattern]
    if {[llength $ports] > 0} {
      set_output_delay -max $output_max -clock core_clock $ports
      set_output_delay -min [expr {-$earliest}] -clock core_clock $ports
    }
  }
  foreach pattern $inputs {
    set ports [get_ports -quiet $pattern]
    if {[llength $ports] > 0} {
      set_input_delay -max $input_max -clock core_clock $ports
      set_input_delay -min $earliest -clock core_clock $ports
    }
  }
}

# The driving outputs below are split. Each must leave its flop through at most an
# inverter, because the driver's budget holds only the flop, the inverter and the
# output buffer.

# Crossbar to slice: the request register (valid_q, head_q, mask_q, data_q)
split_interface xbar {slice_req_valid_o* slice_req_o*} {req_valid_i* req_i*}

# Crossbar to requester port: the credit return register (credit_q)
split_interface xbar {port_credit_o*} {credit_i*}

# Response return to requester port: the line and acknowledge registers
# (rd_valid_q, rd_line_q, ack_valid_q, ack_q)
split_interface rsp {port_rd_valid_o* port_rd_line_o* port_ack_valid_o* port_ack_o*} \
  {rd_line_valid_i* rd_line_i* ack_valid_i* ack_i*}

# Registers to requester ports and slices: the configuration registers of the
# register unit's parts (bankmap_q, part_q, window_q, default_part_q, maint_q,
# inject_q, hold_q, flush_done_q)
split_interface regs {reg_cfg_o*} {reg_cfg_i*}

# Power-fail synchronizer to the registers and slices: its second flop (sync_q)
split_interface power_fail_sync {q_o*} {power_fail_i*}

# Slice to memory port: the fill request register of the MSHR file (ar_valid_q,
# ar_line_q, ar_idx_q)
split_interface slice {fill_req_valid_o* fill_req_o*} {fill_req_valid_i* fill_req_i*}

# Memory port to slice: the R register (r_q) carries the fill beat's fields.
# fill_beat_valid_o is not split, because it also decodes the client.
split_interface mem {fill_beat_o*} {fill_beat_i*}

# Memory port to registers: the error register of the error queues (err_q)
split_interface mem {err_o*} {mem_err_i*}

# The other outputs between units have logic behind their flops and keep the
# 40% budget on both sides. Each could be split once its driver leaves a flop:
# the port's line requests (line_req_valid_o, line_req_o), the slice's credits
# (credit_o), read lines and acknowledges (rd_valid_o, rd_line_o, ack_valid_o,
# ack_o), write-backs (wb_valid_o, wb_o) and status (status_o), the response
# return's read ready (slice_rd_ready_o), and the memory port's ready and done
# outputs (fill_req_ready_o, wb_ready_o, wb_done_valid_o, wb_done_o). The idle
# flags and the slices' event outputs pass through the top's gates, and the
# accept flop of the top (accept_i) has no layout to check its side.

# Asynchronous inputs
# At the top, rst_ni asserts asynchronously and is released through the reset
# synchronizer, and power_fail_i enters through a two-flop synchronizer, so neither
# port has a same-cycle path to time. The synchronizers are laid out as units of
# their own, whose inputs (rst_ni of hyd_rst_sync, d_i of hyd_sync) are these
# asynchronous pins. Every other unit receives both behind the synchronizers, and
# the registers' power_fail_i is then a flop output and stays timed.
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
# The earliest release is one instant on both sides of the tree: the synchronizer
# holds rst_no until it, and every unit's removal check counts on it at rst_ni.
set reset_launch 250
set reset_tree 1000
set reset_release_min 50  ;# the synchronizer's flop next to its pin, the tree taken as zero
set reset_input_max [expr {$reset_launch + $reset_tree}]
set reset_output_max [expr {$clock_period - $reset_launch}]

if {!$top && !$reset_synchronizer && [llength [get_ports -quiet rst_ni]] > 0} {
  set_input_delay -max $reset_input_max -clock core_clock [get_ports rst_ni]
  set_input_delay -min $reset_release_min -clock core_clock [get_ports rst_ni]

  # Assertion clears every flop at once and is held for many cycles, so the
  # falling edge has nothing to meet.
  set_false_path -fall_from [get_ports rst_ni]
}
if {$reset_synchronizer} {
  set_output_delay -max $reset_output_max -clock core_clock [get_ports rst_no]
  set_output_delay -min [expr {-$reset_release_min}] -clock core_clock [get_ports rst_no]
}
