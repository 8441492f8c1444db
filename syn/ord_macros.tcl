# Data array macros of bn_ord

# Place the P lanes in the left two columns and the Cpl lanes in the right two
# Every pin of the macro is on its left edge, so each column faces a channel of its own.
# Upright and mirrored macros alternate up a column, which brings the clock pins of a pair
# within 9 um of each other and keeps each macro clock net short.
set macro_width 8.36
set channel 14.0
set first_x 60.0

# Rows of each column
# Upright rows start on a multiple of 0.048 um and mirrored rows 0.008 um above one, which
# puts the M4 pins of both on the M4 routing tracks.
set row_y {36.0 68.024 100.032 132.056}
set row_orient {R0 MX R0 MX}

foreach {array first_column} {p 0 cpl 2} {
  set lane 0
  while 1 {
    set name [format {u_%s_data_array.g_macro.g_lane\[%d\].u_rf} $array $lane]
    if {[[ord::get_db_block] findInst $name] eq "NULL"} {
      break
    }
    set column [expr {$first_column + $lane / 4}]
    set row [expr {$lane % 4}]
    set x [expr {$first_x + $column * ($macro_width + $channel)}]
    place_macro -macro_name $name -location [list $x [lindex $row_y $row]] \
      -orientation [lindex $row_orient $row]
    incr lane
  }
  if {$lane == 0} {
    error "ord macros: no lane of the $array data array"
  }
}
