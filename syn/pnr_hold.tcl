# Hold repair may insert buffers up to half of the instance count instead of the
# resizer's default fifth. In a block whose flops take its inputs directly, each input
# path needs up to two delay cells against the clock tree latency, and the default cap
# stopped the flow with RSZ-0060.
if {[info procs repair_timing_helper_stock] eq ""} {
  rename repair_timing_helper repair_timing_helper_stock
  proc repair_timing_helper {args} {
    repair_timing_helper_stock {*}$args -max_buffer_percent 50
  }
}
