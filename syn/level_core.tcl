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

# PINS
proc level_pins { } {
  set_io_pin_constraint -pin_names [names [port_bits {up_valid_i up_word_i up_ready_o lost_i}]] \
    -region top:*
  set_io_pin_constraint -pin_names [names [port_bits {down_valid_o down_word_o down_ready_i lost_o}]] \
    -region bottom:*
  set_io_pin_constraint -pin_names [names [port_bits {discriminator_i}]] -region left:*
  set_io_pin_constraint -pin_names [names [port_bits {pixel_analog_o}]] -region right:*
}
