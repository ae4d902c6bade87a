# The abstract of the flow blocks every layer that a unit uses over its whole
# area, which hides the unit's power pins from the grid of its parent. It is
# written again here with the unit's own shapes as obstructions.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# The pin keep-outs of syn/route_hook.tcl, the only routing obstructions on
# the die edge, kept the unit's own wires away from its pins; the parent's
# via to a pin goes into that space, so they leave before the abstract.
set block [ord::get_db_block]
set die [$block getDieArea]
set removed 0
foreach obstruction [$block getObstructions] {
  set box [$obstruction getBBox]
  if { [$box xMin] == [$die xMin] || [$box yMin] == [$die yMin] ||
       [$box xMax] == [$die xMax] || [$box yMax] == [$die yMax] } {
    odb::dbObstruction_destroy $obstruction
    incr removed
  }
}
puts "abstract: $removed pin keep-outs removed"
write_abstract_lef $::env(RESULTS_DIR)/$::env(DESIGN_NAME).lef

# The parent reads the unit's own wires as obstructions, merged into blocks
# where wires lie close together. A wire on a pin's layer that overlaps the
# pin and is no wider than it across its track is the pin's own wire, but the
# parent's router measured the pin's end-of-line keep-out against it: the
# wire that runs 0.05 um past the end of the pixel region's M5 pin tot_o[12]
# gave 32 Lef58EolKeepOut violations in the core that no route could clear.
# Such a wire is written as part of its pin. A merged block is wider than the
# pin and stays an obstruction.
proc lef_rect { line } {
  if { [regexp {^\s*RECT\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)\s*;} $line -> x0 y0 x1 y1] } {
    return [list $x0 $y0 $x1 $y1]
  }
  return {}
}

proc overlaps { a b } {
  lassign $a ax0 ay0 ax1 ay1
  lassign $b bx0 by0 bx1 by1
  return [expr { $ax0 <= $bx1 && $bx0 <= $ax1 && $ay0 <= $by1 && $by0 <= $ay1 }]
}

proc merge_pin_wires { file } {
  set handle [open $file r]
  set lines [split [read $handle] "\n"]
  close $handle

  # pass 1: the rectangles of the signal pins and of the obstructions, by layer
  set pins {}
  set obstructions {}
  set pin ""
  set in_obs 0
  set layer ""
  set index 0
  foreach line $lines {
    if { [regexp {^  PIN (\S+)} $line -> name] } {
      set pin $name
      set power 0
    } elseif { $pin ne "" && [regexp {USE (POWER|GROUND)} $line] } {
      set power 1
    } elseif { $pin ne "" && $line eq "  END $pin" } {
      set pin ""
    } elseif { [regexp {^  OBS} $line] } {
      set in_obs 1
    } elseif { $in_obs && [regexp {^  END} $line] } {
      set in_obs 0
    } elseif { [regexp {^\s*LAYER (\S+)} $line -> layer] } {
    } elseif { [llength [set rect [lef_rect $line]]] } {
      if { $pin ne "" && !$power } {
        dict lappend pins $layer [list $pin $rect]
      } elseif { $in_obs } {
        dict lappend obstructions $layer [list $index $rect]
      }
    }
    incr index
  }

  # pass 2: obstructions that continue a pin's own wire along its track
  set moved {}
  dict for {layer shapes} $pins {
    if { ![dict exists $obstructions $layer] } {
      continue
    }
    foreach shape $shapes {
      lassign $shape pin rect
      lassign $rect px0 py0 px1 py1
      foreach obstruction [dict get $obstructions $layer] {
        lassign $obstruction row obstruction_rect
        lassign $obstruction_rect ox0 oy0 ox1 oy1
        set on_track [expr { ($ox0 >= $px0 && $ox1 <= $px1) || ($oy0 >= $py0 && $oy1 <= $py1) }]
        if { $on_track && [overlaps $rect $obstruction_rect] && ![info exists removed($row)] } {
          dict lappend moved $pin [list $layer $obstruction_rect]
          set removed($row) 1
        }
      }
    }
  }

  # pass 3: write the file again with those rectangles in their pins' ports
  set out {}
  set pin ""
  set index 0
  foreach line $lines {
    if { [regexp {^  PIN (\S+)} $line -> name] } {
      set pin $name
    }
    if { $pin ne "" && [regexp {^    END\s*$} $line] && [dict exists $moved $pin] } {
      foreach shape [dict get $moved $pin] {
        lassign $shape layer rect
        lappend out "      LAYER $layer ;" "        RECT  [join $rect { }] ;"
      }
      dict unset moved $pin
    }
    if { ![info exists removed($index)] } {
      lappend out $line
    }
    incr index
  }
  set handle [open $file w]
  puts -nonewline $handle [join $out "\n"]
  close $handle
  return [array size removed]
}

set lef $::env(RESULTS_DIR)/$::env(DESIGN_NAME).lef
puts "abstract: [merge_pin_wires $lef] obstructions joined to the pins whose wires they are"
