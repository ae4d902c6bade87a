# Hardened units are placed at fixed sites by the level's own file
# (syn/level_UNIT.tcl): regions on a 4 x 4 grid in the core, cores at the
# 400 um pitch of the matrix, end-of-column FIFOs under their columns, merge
# nodes between the columns they join and the other periphery units in a row
# near the merge root.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# A macro's pins lie on its own routing tracks, so its origin is snapped to
# 8.64 um, the least common multiple of the track pitches of every layer and
# of the site, to put them on the parent's tracks. Off the tracks the router
# found no access point for some pins of the pixel regions in the core.
proc place_at { inst x y } {
  global dbu
  set grid [expr { round(8.64 * $dbu) }]
  set lx [expr { round(double($x) * $dbu / $grid) * $grid }]
  set ly [expr { round(double($y) * $dbu / $grid) * $grid }]
  $inst setOrient R0
  $inst setLocation $lx $ly
  $inst setPlacementStatus FIRM
}

proc size_of { inst } {
  global dbu
  set master [$inst getMaster]
  return [list [expr { [$master getWidth] / double($dbu) }] \
    [expr { [$master getHeight] / double($dbu) }]]
}

source $::env(OMR_ROOT)/syn/level_$::env(OMR_UNIT).tcl
puts "place_macros: [level_macros $block] macros placed"
