# Timing repair with the largest buffer cap

# Every input bit of a unit reaches its flops with a minimum delay of 0 and
# needs a chain of hold buffers once the clock tree adds its insertion delay.
# Wide ports pass the default cap of 20% of the unit's cells, so the cap is
# raised to 100%, the most that repair_timing takes.
if {[info commands orfs_repair_timing_helper] eq ""} {
  rename repair_timing_helper orfs_repair_timing_helper
  proc repair_timing_helper {args} {
    orfs_repair_timing_helper {*}$args -max_buffer_percent 100
  }
}
