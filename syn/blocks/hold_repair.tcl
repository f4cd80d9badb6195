# Sourced by the flow before its clock tree and global routing steps in
# each encoder block. Every block input reaches a flop through a short
# cone, and the SDC holds each input's minimum delay at 5% of the core
# period from the ideal clock edge, while the block's own clock tree
# reaches those flops 250 to 415 ps later. Each boundary input therefore
# needs a few hundred picoseconds of hold delay, over a thousand of them
# in each block, which is more buffering than the flow's default limit of
# 20% of the instance count allows. The constraint stays as it is; this
# only lets the flow's timing repair insert the buffers it needs.

rename repair_timing_helper sbt_stock_repair_timing_helper

proc repair_timing_helper { args } {
  sbt_stock_repair_timing_helper {*}$args -max_buffer_percent 80
}
