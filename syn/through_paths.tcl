# Combinational paths of the core from its column inputs to the column's
# ready (up_ready_o), read by syn/place_pins.tcl and syn/place_through.tcl.
#
# up_ready_o is a function of up_valid_i and the token flag of up_word_i, as
# the column stage specifies, and both ends are on the top edge. Global
# placement put the three gates of the path beside the hold and skid flops
# they also read, 280 um lower, and the core's first complete route lost
# 57 ps at WC on that wire. The ports of the path therefore take a span in
# the middle of the top edge, and the gates are fixed (FIRM) in a row just
# under it. Cells and ports are found by timing the paths, not by name.
set through_span 180-210
set through_row_y 378

# {ports cells} of every path from the column inputs to up_ready_o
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
    error "through_paths: no combinational path from the column inputs to up_ready_o"
  }
  return [list [lsort [dict keys $ports]] [lsort [dict keys $cells]]]
}
