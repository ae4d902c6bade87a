# Pin sides of the levels that place macros, given by each level's own file
# (syn/level_UNIT.tcl) with the helpers below.
# bits of the named ports, by bit index
proc port_bits { ports } {
  set bits {}
  foreach bterm [[ord::get_db_block] getBTerms] {
    set name [$bterm getName]
    regexp {^([^\[]+)(\[(\d+)\])?$} $name -> base - index
    if { [lsearch -exact $ports $base] >= 0 } {
      lappend bits [list $name $base [expr { $index eq "" ? 0 : $index }]]
    }
  }
  return $bits
}

proc names { bits } {
  set result {}
  foreach bit $bits {
    lappend result [lindex $bit 0]
  }
  return $result
}

# per-column bus ports on one edge, each column within its own span
proc column_pins { ports columns edge origin } {
  foreach port $ports {
    set bits [port_bits [list $port]]
    set per_column [expr { [llength $bits] / $columns }]
    for { set column 0 } { $column < $columns } { incr column } {
      set group {}
      foreach bit $bits {
        if { [lindex $bit 2] / $per_column == $column } {
          lappend group [lindex $bit 0]
        }
      }
      set low [expr { $origin + 400 * $column + 20 }]
      set_io_pin_constraint -pin_names $group -region $edge:$low-[expr { $low + 360 }]
    }
  }
}

source $::env(OMR_ROOT)/syn/level_$::env(OMR_UNIT).tcl
level_pins
