# Timing repair with an unbounded buffer budget, sourced before CTS and global route
#
# A unit with many ports per flop can need more hold buffers than the resizer's
# default share of the instance count, so we lift that share.

rename repair_timing_helper orfs_repair_timing_helper

proc repair_timing_helper { args } {
  orfs_repair_timing_helper {*}$args -max_buffer_percent 100
}
