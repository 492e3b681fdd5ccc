# Hold repair may insert as many buffers as the block has instances
# The flow caps hold buffers at 20% of the instances. The units with many pins
# need more, because every input bit that feeds a flop directly is padded by about
# the latency of the clock tree, which the port delays do not see at the far flop.
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper {args} {
  flow_repair_timing_helper -max_buffer_percent 100 {*}$args
}
