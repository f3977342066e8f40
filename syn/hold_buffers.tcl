# Lift the resizer's hold buffer cap of 20 % of the instances. A unit laid out
# alone has its input delays on an ideal clock but about 200 ps of clock tree
# at its flops, and a small unit with wide inputs needs more hold buffers than
# the cap allows.
if {[info commands ::cj_repair_timing_stock] eq ""} {
  rename ::repair_timing ::cj_repair_timing_stock
  proc ::repair_timing {args} {
    ::cj_repair_timing_stock -max_buffer_percent 100 {*}$args
  }
}
