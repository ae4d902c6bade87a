# Routed nets and the worst and total negative slack of each corner, one line
# each, for the layout report. A figure that cannot be taken is left out,
# which the report reads as missing.
set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# ROUTED NETS
# A signal net with two or more pins needs wires.
set nets 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] ne "SIGNAL" } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] ne "NULL" } {
    incr routed
  }
}
puts $report "nets routed $routed of $nets"

# SLACK BY CORNER
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    if { [catch {
      set scene [sta::find_scene $corner]
      set worst [sta::time_sta_ui [sta::worst_slack_scene $scene $min_max]]
      set total [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $scene $min_max]]
      puts $report [format "slack %s %s worst %.1f total %.1f" $corner $check $worst $total]
    } message] } {
      puts "signoff_report: $corner $check: $message"
    }
  }
}

# One slack line and one endpoint count for the paths that find_timing_paths
# gives with the options in ARGS. No path at all is an error, which leaves the
# line out, and the report reads that as missing.
proc report_ends { report corner check min_max args } {
  if { [catch {
    set ends [find_timing_paths {*}$args -path_delay $min_max -scenes $corner \
      -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
    if { [llength $ends] == 0 } {
      error "no timed path"
    }
    set worst [sta::time_sta_ui [[lindex $ends 0] slack]]
    set total 0.0
    foreach end $ends {
      set slack [sta::time_sta_ui [$end slack]]
      if { $slack < 0 } {
        set total [expr { $total + $slack }]
      }
    }
    puts $report [format "slack %s %s worst %.1f total %.1f" $corner $check $worst $total]
    puts $report [format "endpoints %s %s %d" $corner $check [llength $ends]]
  } message] } {
    puts "signoff_report: $corner $check: $message"
  }
}

# RESET RECOVERY AND REMOVAL
# The asynchronous pins of the flops are timed after clock-tree synthesis
# (syn/cts_hook.tcl).
set async_pins [all_registers -async_pins]
foreach corner $::env(CORNERS) {
  foreach {check min_max} {recovery max removal min} {
    report_ends $report $corner $check $min_max -to $async_pins
  }
}

# SAMPLING INSTANT
# The wire from a discriminator pin to the first sampler stage, or to the pin
# of the pixel region that holds it, against the bound of the SDC.
set discriminators [get_ports -quiet discriminator_i*]
if { [llength $discriminators] > 0 } {
  foreach corner $::env(CORNERS) {
    report_ends $report $corner sampling max -from $discriminators
  }
}
close $report
