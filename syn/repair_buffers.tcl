# Hold repair may need more buffers than the flow's default limit of a fifth
# of a unit's cells: the routed wires of a small unit's ports and its reset
# removal paths are repaired here too. The limit is raised so that the repair
# is never cut short; the buffers it inserts are counted in the layout report.
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper { args } {
  flow_repair_timing_helper {*}$args -max_buffer_percent 100
}
