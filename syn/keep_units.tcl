# Periphery units stay as their own modules, so cells, area and slack can be
# read per unit from the netlist.
if { $::env(DESIGN_NAME) eq "omr_periphery" } {
  setattr -set keep_hierarchy 1 omr_periphery/c:u_* omr_periphery/c:g_eoc*
}

# HARDENED UNITS
# A black-boxed unit keeps every parameter of its RTL on the cell, and the
# netlist reader of the flow takes none, so they are dropped here.
set listing [file join $::env(OBJECTS_DIR) macro_cells.txt]
foreach cell [expr {[info exists ::env(OMR_MACRO_CELLS)] ? $::env(OMR_MACRO_CELLS) : ""}] {
  tee -q -o $listing dump t:$cell
  set names {}
  foreach line [split [read [set file [open $listing]]] "\n"] {
    if { [regexp {^\s*parameter \\(\S+) } $line -> name] } {
      lappend names $name
    }
  }
  close $file
  foreach name [lsort -unique $names] {
    setparam -unset $name t:$cell
  }
}

# The per-pixel ports of the matrix end on the analog front ends inside each
# core's footprint, so they are not brought out to the edge of the matrix.
if { $::env(DESIGN_NAME) eq "omr_matrix" } {
  delete -port omr_matrix/discriminator_i omr_matrix/pixel_analog_o
}
