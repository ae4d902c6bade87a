# Fixes the gates of the core's paths from its column inputs to up_ready_o
# (syn/through_paths.tcl) in the row under the span of their ports. The
# macro placer of the flow refuses fixed cells, and the floorplan's last
# hook after it and after the tap cells is the power grid, so
# syn/pdn_macros.tcl sources this file.
source $::env(OMR_ROOT)/syn/through_paths.tcl

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
lassign [split $through_span -] span_low span_high

# the row segment under the span whose bottom is nearest the wanted height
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
  error "place_through: no row spans top:$through_span"
}
set row_box [$row getBBox]
set site [[$row getSite] getWidth]

# cells already in the row (tap cells)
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

# side by side from the middle of the span, a micron apart, around tap cells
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
puts "place_through: [llength $through_cells] cells of the paths to $through_ports fixed\
  at y [expr { [$row_box yMin] / double($dbu) }] um"
