# Floorplan of the core: 16 pixel regions on a 92 um grid, the column bus
# entering at the top and leaving at the bottom.

# MACROS
proc level_macros { block } {
  set placed 0
  foreach inst [$block getInsts] {
    if { [[$inst getMaster] getName] eq "omr_pixel_region" } {
      regexp {g_region\[(\d+)\]} [string map {\\ ""} [$inst getName]] -> region
      place_at $inst [expr { 20 + ($region % 4) * 92 }] [expr { 20 + ($region / 4) * 92 }]
      incr placed
    }
  }
  return $placed
}

# PORT-TO-PORT PATHS
# The column's ready (up_ready_o) is a combinational function of up_valid_i
# and the token flag of up_word_i, and both ends are on the top edge. Global
# placement put the three gates of the path beside the hold and skid flops
# they also read, 280 um lower, and the core's first complete route lost
# 57 ps at WC on that wire. The ports of the path therefore take a span in
# the middle of the top edge, and the gates are fixed (FIRM) in a row just
# under it once the tap cells are in. Cells and ports are found by timing
# the paths, not by name.
set ::through_span 180-210
set ::through_row_y 378

proc through_paths { } {
  set cells {}
  set ports {}
  foreach path [find_timing_paths -from [get_ports {up_valid_i up_word_i* lost_i}] \
                  -to [get_ports up_ready_o] -group_path_count 1000 \
                  -endpoint_path_count 1000 -unique_paths_to_endpoint] {
    foreach point [get_property $path points] {
      set pin [get_property $point pin]
      if { [get_property $pin is_port] } {
        dict set ports [get_full_name $pin] 1
      } else {
        dict set cells [get_full_name [get_cells -of_objects $pin]] 1
      }
    }
  }
  if { [dict size $cells] == 0 } {
    error "level_core: no combinational path from the column inputs to up_ready_o"
  }
  return [list [lsort [dict keys $ports]] [lsort [dict keys $cells]]]
}

# PINS
proc level_pins { } {
  set through_span $::through_span
  lassign [through_paths] through_ports through_cells
  set_io_pin_constraint -pin_names $through_ports -region top:$through_span
  set top {}
  foreach name [names [port_bits {up_valid_i up_word_i up_ready_o lost_i}]] {
    if { [lsearch -exact $through_ports $name] < 0 } {
      lappend top $name
    }
  }
  set_io_pin_constraint -pin_names $top -region top:*
  set_io_pin_constraint -pin_names [names [port_bits {down_valid_o down_word_o down_ready_i lost_o}]] \
    -region bottom:*
  set_io_pin_constraint -pin_names [names [port_bits {discriminator_i}]] -region left:*
  set_io_pin_constraint -pin_names [names [port_bits {pixel_analog_o}]] -region right:*
  puts "level_core: ports $through_ports at top:$through_span"
}

# GATES UNDER THE SPAN
# The macro placer of the flow refuses fixed cells, so they are placed after
# the power grid, the floorplan's last step, in the row segment under the
# span whose bottom is nearest the wanted height, around the tap cells.
proc level_after_grid { block } {
  set through_span $::through_span
  set through_row_y $::through_row_y
  set dbu [$block getDbUnitsPerMicron]
  lassign [split $through_span -] span_low span_high

  set row ""
  foreach candidate [$block getRows] {
    set box [$candidate getBBox]
    if { [$box xMin] > $span_low * $dbu || [$box xMax] < $span_high * $dbu } {
      continue
    }
    set distance [expr { abs([$box yMin] - $through_row_y * $dbu) }]
    if { $row eq "" || $distance < $row_distance } {
      set row $candidate
      set row_distance $distance
    }
  }
  if { $row eq "" } {
    error "level_core: no row spans top:$through_span"
  }
  set row_box [$row getBBox]
  set site [[$row getSite] getWidth]

  set taken {}
  foreach inst [$block getInsts] {
    if { [$inst getPlacementStatus] in {NONE UNPLACED} } {
      continue
    }
    set box [$inst getBBox]
    if { [$box yMax] > [$row_box yMin] && [$box yMin] < [$row_box yMax] } {
      lappend taken [list [$box xMin] [$box xMax]]
    }
  }

  # side by side from the middle of the span, a micron apart
  set gap [expr { round(1.0 * $dbu / $site) * $site }]
  set x [expr { [$row_box xMin] + round((($span_low + $span_high) / 2.0 - 5) * $dbu / $site) * $site }]
  lassign [through_paths] through_ports through_cells
  foreach name $through_cells {
    set inst [$block findInst $name]
    set width [[$inst getMaster] getWidth]
    set moved 1
    while { $moved } {
      set moved 0
      foreach span $taken {
        lassign $span low high
        if { $x < $high && $x + $width > $low } {
          set x [expr { [$row_box xMin] + (($high - [$row_box xMin] + $site - 1) / $site) * $site }]
          set moved 1
        }
      }
    }
    $inst setOrient [$row getOrient]
    $inst setLocation $x [$row_box yMin]
    $inst setPlacementStatus FIRM
    lappend taken [list $x [expr { $x + $width }]]
    set x [expr { $x + $width + $gap }]
  }
  puts "level_core: [llength $through_cells] cells of the paths to $through_ports fixed\
    at y [expr { [$row_box yMin] / double($dbu) }] um"
}
