# Buffer limit of timing repair

# Let timing repair add buffers up to 40% of the instances rather than the
# tool's 20%. Every input of an ASAP7 SRAM or register-file macro needs 50 ps
# of hold, so a unit with several hundred macro inputs needs a few buffers at
# each, and hold repair in clock tree synthesis of ptr_egress stopped at the
# 20% limit with 3,404 buffers.
if {[info commands ptr_repair_timing_base] eq ""} {
  rename repair_timing_helper ptr_repair_timing_base
  proc repair_timing_helper {args} {
    ptr_repair_timing_base {*}$args -max_buffer_percent 40
  }
}
