# Timing repair without the default buffer cap

# Every input bit of a unit reaches its flops with a minimum delay of 0 and
# needs a chain of hold buffers once the clock tree adds its insertion delay.
# Wide ports then pass the default cap of 20% of the unit's cells many times
# over (12,102 buffers on the large memory port's 8,761 cells), so the cap is
# raised to ten times the unit's size.
if {[info commands orfs_repair_timing_helper] eq ""} {
  rename repair_timing_helper orfs_repair_timing_helper
  proc repair_timing_helper {args} {
    orfs_repair_timing_helper {*}$args -max_buffer_percent 1000
  }
}
