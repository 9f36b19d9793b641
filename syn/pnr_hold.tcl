# Timing repair with an unbounded buffer budget, sourced before CTS and global route
#
# Every input port has a 20 ps minimum delay against an ideal launch, while our
# flops see the whole clock tree, so a unit with many ports per flop needs more
# hold buffers than the resizer's default share of the instance count. We lift
# that share instead of touching the constraint.

rename repair_timing_helper orfs_repair_timing_helper

proc repair_timing_helper { args } {
  orfs_repair_timing_helper {*}$args -max_buffer_percent 100
}
