# Hold repair at the ports of a small unit needs more buffers than the flow's
# default of a fifth of the cells. Every data input of a unit is budgeted an
# arrival of 30 ps, which is well inside the unit's own clock insertion delay,
# so most input bits of a merge node or FIFO take one or two hold buffers.
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper { args } {
  flow_repair_timing_helper {*}$args -max_buffer_percent 100
}
