set top $::env(OMR_TOP)
set corner $::env(OMR_CORNER)
set report $::env(OMR_REPORT)
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM

# LIBRARIES
# The same library files as the platform's corner lists.
if { $corner eq "WC" } {
  set process SS
} elseif { $corner eq "BC" } {
  set process FF
} else {
  error "unknown corner $corner"
}
set libs {}
foreach {group date} {AO 211120.lib.gz INVBUF 220122.lib.gz OA 211120.lib.gz
  SIMPLE 211120.lib.gz SEQ 220123.lib} {
  lappend libs $lib_dir/asap7sc7p5t_${group}_RVT_${process}_nldm_$date
}
lappend libs $lib_dir/fakeregfile_128x64.lib
foreach lib $libs {
  read_liberty $lib
}

read_verilog $::env(OMR_NETLIST)
link_design $top

# PORT-TO-PORT PATHS
# Every path from an input other than clk_i to an output is listed. The
# search runs on the bare netlist before the SDC is read, so that no false
# path on the reset, the static inputs or the discriminator hides an arc, and
# each path is found unconstrained. The clear and preset arcs of the flops are
# left off, because reset assertion reaches the outputs through the flops by
# design. The search does not pass a latch, so every latch is listed as well.
if { $corner eq "WC" && [info exists ::env(OMR_PORT_CHECK)] && $::env(OMR_PORT_CHECK) } {
  sta::set_preset_clr_arcs_enabled 0
  set inputs {}
  foreach port [delete_from_list [all_inputs] [get_ports clk_i]] {
    dict set inputs [get_full_name $port] $port
  }
  set paths_found 0
  foreach path [find_timing_paths -from [dict values $inputs] -to [all_outputs] -unconstrained \
      -group_path_count 1000000 -endpoint_path_count 1] {
    set output [get_property $path endpoint]
    set remaining $inputs
    while { [dict size $remaining] > 0 } {
      set paths [find_timing_paths -from [dict values $remaining] -to $output -unconstrained \
        -group_path_count 1 -endpoint_path_count 1]
      if { [llength $paths] == 0 } {
        break
      }
      set start [get_full_name [get_property [lindex $paths 0] startpoint]]
      if { ![dict exists $remaining $start] } {
        error "port check: startpoint $start is no input port"
      }
      puts "ports path $start -> [get_full_name $output]"
      dict unset remaining $start
      incr paths_found
    }
  }
  set latches [all_registers -level_sensitive -cells]
  foreach latch $latches {
    puts "ports latch [get_full_name $latch]"
  }
  if { $paths_found + [llength $latches] > 0 } {
    puts "ports failed: $paths_found input-to-output paths, [llength $latches] latches"
  } else {
    puts "ports no input-to-output path"
  }
}

read_sdc $::env(OMR_SDC)

# WHOLE UNIT
proc worst { group type } {
  set paths [find_timing_paths -to $group -path_delay $type -group_path_count 1]
  if { [llength $paths] == 0 } {
    error "no constrained $type path"
  }
  return [format "%.0f" [get_property [lindex $paths 0] slack]]
}

set endpoints [concat [all_registers -data_pins] [all_outputs]]
puts "result $top setup [worst $endpoints max] hold [worst $endpoints min]"
set internal [find_timing_paths -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -path_delay max -group_path_count 1]
if { [llength $internal] > 0 } {
  puts [format "result %s register-to-register setup %.0f" $top \
    [get_property [lindex $internal 0] slack]]
}

# UNITS KEPT AS MODULES
# Endpoints are split by the top-level instance that holds them, and the 56
# end-of-column FIFOs count as one unit.
set kept {}
foreach cell [get_cells *] {
  if { [get_property $cell is_hierarchical]
       && ![string match omr_tmr_copy* [get_property $cell ref_name]] } {
    dict set kept [get_full_name $cell] 1
  }
}
set units {}
foreach pin [all_registers -data_pins] {
  set parts [split [get_full_name $pin] /]
  if { [llength $parts] > 2 } {
    set unit [lindex $parts 0]
    if { [dict exists $kept $unit] } {
      regsub {^g_eoc\[[0-9]+\]\.} $unit {} unit
      dict lappend units $unit $pin
    }
  }
}
# A unit whose registers only load constants (a reset synchronizer) has no
# timed path into them, which is reported as such rather than as a slack.
dict for {unit pins} $units {
  if { [catch { set line "setup [worst $pins max] hold [worst $pins min]" }] } {
    set line "no timed path into its registers"
  }
  puts "result $unit $line"
}

# AREA AND CELLS
# Leaf cells are counted per top-level instance that holds them, like the
# endpoints above, and the rest under the unit itself.
set flops {}
foreach cell [all_registers -cells] {
  dict set flops [get_full_name $cell] 1
}
set tally {}
foreach cell [get_cells -hierarchical *] {
  if { [get_property $cell is_hierarchical] } {
    continue
  }
  set parts [split [get_full_name $cell] /]
  set unit $top
  if { [llength $parts] > 1 } {
    set first [lindex $parts 0]
    if { [dict exists $kept $first] } {
      regsub {^g_eoc\[[0-9]+\]\.} $first {} unit
    }
  }
  set library_cell [get_lib_cells -quiet */[get_property $cell ref_name]]
  if { [llength $library_cell] != 1 } {
    puts "black box [get_full_name $cell] ([get_property $cell ref_name])"
    dict incr tally "$unit boxes"
    continue
  }
  set area [get_property [lindex $library_cell 0] area]
  set flop [dict exists $flops [get_full_name $cell]]
  foreach key [list $unit total] {
    dict incr tally "$key cells"
    dict incr tally "$key flops" $flop
    if { ![dict exists $tally "$key area"] } {
      dict set tally "$key area" 0.0
    }
    dict set tally "$key area" [expr { [dict get $tally "$key area"] + $area }]
  }
}
foreach key [dict keys $tally "* cells"] {
  set unit [lindex $key 0]
  puts [format "result %s cells %d flops %d area %.1f" $unit [dict get $tally "$unit cells"] \
    [dict get $tally "$unit flops"] [dict get $tally "$unit area"]]
}

# TRIPLICATION
# Every group of copies left in the netlist must have all three.
set groups {}
foreach cell [get_cells -hierarchical *] {
  if { [string match omr_tmr_copy* [get_property $cell ref_name]] } {
    regsub {u_copy_[abc]$} [get_full_name $cell] {} group
    dict incr groups $group
  }
}
set canonical [open $::env(OMR_CANONICAL)]
set expected [regexp -all -line {^module \\omr_tmr_reg\$} [read $canonical]]
close $canonical
set short [expr { abs($expected - [dict size $groups]) }]
dict for {group count} $groups {
  if { $count != 3 } {
    puts "triplication: $group has $count copies"
    incr short
  }
}
puts "result triplication $expected registers, [dict size $groups] groups, $short short"
if { $short > 0 } {
  exit 1
}

# PATHS
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout} -digits 0 > $report.setup.rpt
report_checks -path_delay min -group_path_count 5 -digits 0 > $report.hold.rpt
report_checks -path_delay max -group_path_count 200 -format end -digits 0 > $report.ends.rpt
