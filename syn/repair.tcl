# Repair limit at clock-tree synthesis and global routing

# The flow stops hold repair once its buffers reach 20% of the block's
# instances. A block that registers its inputs straight from the ports
# (itb_walk_intake takes the whole job word into flops) needs two or three
# hold buffers on every such input against the minimum input delay, so we
# allow 40%.
if {[info commands itb_flow_repair_timing] eq {}} {
  rename repair_timing_helper itb_flow_repair_timing
  proc repair_timing_helper {args} {
    itb_flow_repair_timing {*}$args -max_buffer_percent 40
  }
}
