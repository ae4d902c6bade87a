# Periphery units stay as their own modules, so cells, area and slack can be
# read per unit from the netlist.
if { $::env(DESIGN_NAME) eq "omr_periphery" } {
  setattr -set keep_hierarchy 1 omr_periphery/c:u_* omr_periphery/c:g_eoc*
}

# HARDENED UNITS
# A macro is built with the parameters of its parent, and the netlist reader
# of the flow takes no parameters on a cell, so they are dropped here.
foreach cell [split [expr {[info exists ::env(OMR_MACRO_CELLS)] ? $::env(OMR_MACRO_CELLS) : ""}]] {
  if { $cell ne "" } {
    foreach name {BUFFER_DEPTH NUM_TAGS MAX_LATENCY CORE_COLS} {
      setparam -unset $name t:$cell
    }
  }
}

# The per-pixel ports of the matrix end on the analog front ends inside each
# core's footprint, so they are not brought out to the edge of the matrix.
if { $::env(DESIGN_NAME) eq "omr_matrix" } {
  delete -port omr_matrix/discriminator_i omr_matrix/pixel_analog_o
}
