# Pin sides of the hardened levels. The column interface of the periphery and
# of the matrix sits at the edge they share, under or over each column, and
# the column bus of a core enters at its top and leaves at its bottom.
set block [ord::get_db_block]
set design $::env(DESIGN_NAME)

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

# PORT-TO-PORT PATHS OF THE CORE
# The column's ready (up_ready_o) is a combinational function of up_valid_i
# and the token flag of up_word_i. Its ports take the middle of the top edge,
# and syn/place_through.tcl fixes the gates of the path under them.
source $::env(OMR_ROOT)/syn/through_paths.tcl

if { $design eq "omr_core" } {
  lassign [through_paths] through_ports through_cells
  set_io_pin_constraint -pin_names $through_ports -region top:$through_span
  set top {}
  foreach name [names [port_bits {up_valid_i up_word_i up_ready_o lost_i}]] {
    if { [lsearch -exact $through_ports $name] < 0 } {
      lappend top $name
    }
  }
  set_io_pin_constraint -pin_names $top -region top:*
  puts "place_pins: ports $through_ports at top:$through_span"
  set bottom [port_bits {down_valid_o down_word_o down_ready_i lost_o}]
  set_io_pin_constraint -pin_names [names $bottom] -region bottom:*
  set_io_pin_constraint -pin_names [names [port_bits {discriminator_i}]] -region left:*
  set_io_pin_constraint -pin_names [names [port_bits {pixel_analog_o}]] -region right:*
} elseif { $design eq "omr_matrix" } {
  column_pins {col_valid_o col_word_o col_ready_i col_lost_o} 8 bottom 10
} elseif { $design eq "omr_periphery" } {
  column_pins {col_valid_i col_word_i col_ready_o col_lost_i} 56 top 0
  set_io_pin_constraint -pin_names [names [port_bits {bcast_o pixcfg_rsp_i matrix_seu_i}]] \
    -region top:12820-13180
}
