# Floorplan of the periphery: a strip under the 56 columns, the column
# interface at its top edge.

# MACROS
# End-of-column FIFOs sit under their columns and merge nodes between the
# columns they join. The other units, and the register files of the block
# FIFO between the event builder and the formatter, sit in a row near the
# merge root. The flow's macro placer had put the register files at the far
# end of the strip, 10 mm from the units that use them.
proc level_macros { block } {
  set placed 0
  set row {}
  foreach inst [$block getInsts] {
    set name [string map {\\ ""} [$inst getName]]
    set master [[$inst getMaster] getName]
    lassign [size_of $inst] width height
    if { $master eq "omr_eoc_fifo" } {
      regexp {g_eoc\[(\d+)\]} $name -> column
      place_at $inst [expr { 400 * $column + 200 - $width / 2 }] [expr { 285 - $height }]
      incr placed
    } elseif { $master eq "omr_merge_node" } {
      regexp {g_level\[(\d+)\].*g_link\[(\d+)\]} $name -> level link
      set x [expr { 400 * ((2 * $link + 1) << $level) }]
      place_at $inst [expr { $x - $width / 2 }] 15
      incr placed
    } elseif { [string match omr_* $master] || [string match fakeregfile_* $master] } {
      lappend row [list $master $name $inst $width]
    }
  }

  set x 12200
  foreach unit [lsort -index 1 $row] {
    lassign $unit master name inst width
    place_at $inst $x 70
    set x [expr { $x + $width + 20 }]
    incr placed
  }
  return $placed
}

# PINS
proc level_pins { } {
  column_pins {col_valid_i col_word_i col_ready_o col_lost_i} 56 top 0
  set_io_pin_constraint -pin_names [names [port_bits {bcast_o pixcfg_rsp_i matrix_seu_i}]] \
    -region top:12820-13180
}
