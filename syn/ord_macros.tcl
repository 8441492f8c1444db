# Data array macros of bn_ord

# Stack the P lanes and then the Cpl lanes in columns of four at the centre of the core
# Every pin of the macro is on its left edge, so each column faces a channel of its own.
# Upright and mirrored macros alternate up a column, which brings the clock pins of a pair
# within 9 um of each other and keeps each macro clock net short.
set macro_width 8.36
set macro_height 28.0
set channel 14.0
set column_rows 4

# Rows of a column
# Upright rows start on a multiple of 0.048 um and mirrored rows 0.008 um above one, which
# puts the M4 pins of both on the M4 routing tracks.
set row_offset {0.0 32.024 64.032 96.056}
set row_orient {R0 MX R0 MX}
set track_pitch 0.048

# Collect the lanes of each array
set block [ord::get_db_block]
set lanes {}
foreach array {p cpl} {
  set names {}
  while 1 {
    set name [format {u_%s_data_array.g_macro.g_lane\[%d\].u_rf} $array [llength $names]]
    if {[$block findInst $name] eq "NULL"} {
      break
    }
    lappend names $name
  }
  if {[llength $names] == 0} {
    error "ord macros: no lane of the $array data array"
  }
  lappend lanes $names
}

# Centre the block in the core
set columns 0
foreach names $lanes {
  incr columns [expr {([llength $names] + $column_rows - 1) / $column_rows}]
}
set rows [expr {min($column_rows, [llength [lindex $lanes 0]])}]
set width [expr {$columns * $macro_width + ($columns - 1) * $channel}]
set height [expr {[lindex $row_offset [expr {$rows - 1}]] + $macro_height}]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set first_x [expr {round((([$core xMin] + [$core xMax]) / 2.0 / $dbu - $width / 2.0) * 1000) / 1000.0}]
set first_y [expr {floor((([$core yMin] + [$core yMax]) / 2.0 / $dbu - $height / 2.0) / $track_pitch) * $track_pitch}]

# Place each array from its own first column
set column 0
foreach names $lanes {
  set lane 0
  foreach name $names {
    set x [expr {$first_x + ($column + $lane / $column_rows) * ($macro_width + $channel)}]
    set row [expr {$lane % $column_rows}]
    set y [expr {$first_y + [lindex $row_offset $row]}]
    place_macro -macro_name $name -location [list $x $y] -orientation [lindex $row_orient $row]
    incr lane
  }
  incr column [expr {($lane + $column_rows - 1) / $column_rows}]
}
