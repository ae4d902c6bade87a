# Floorplan of the matrix: 8 x 8 cores at the 400 um pitch, the column
# interface at the bottom edge under each column.

# MACROS
proc level_macros { block } {
  set placed 0
  foreach inst [$block getInsts] {
    if { [[$inst getMaster] getName] eq "omr_core" } {
      regexp {g_column\[(\d+)\].*g_core\[(\d+)\]} [string map {\\ ""} [$inst getName]] -> column row
      place_at $inst [expr { 10 + 400 * $column }] [expr { 200 + 400 * (7 - $row) }]
      incr placed
    }
  }
  return $placed
}

# PINS
proc level_pins { } {
  column_pins {col_valid_o col_word_o col_ready_i col_lost_o} 8 bottom 10
}
