# Periphery units stay as their own modules, so cells, area and slack can be
# read per unit from the netlist.
if { $::env(DESIGN_NAME) eq "omr_periphery" } {
  setattr -set keep_hierarchy 1 omr_periphery/c:u_* omr_periphery/c:g_eoc*
}
