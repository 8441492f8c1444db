# bn_ord macro placement

# Set the column pitch
# Every pin of the macro is on its left edge, so each column faces a channel of its own.
set macro_width 8.36
set channel 14.0
set first_x 60.0

# Set the rows of each column
# Start upright rows on a multiple of 0.048 um and mirrored rows 0.008 um above one, so that
# the M4 pins of both fall on the M4 tracks. Alternating the orientation brings the clock
# pins of a pair within 9 um and keeps each macro clock net short.
set row_y {36.0 68.024 100.032 132.056}
set row_orient {R0 MX R0 MX}

# Place the P lanes in the left two columns and the Cpl lanes in the right two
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
