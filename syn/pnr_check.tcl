# Layout sign-off check

source $::env(SCRIPTS_DIR)/load.tcl

set failures {}

proc fail {message} {
  global failures
  puts "pnr_check: FAIL $message"
  lappend failures $message
}

# Stop at once on a missing file
proc need_file {path} {
  if {![file exists $path]} {
    puts "pnr_check: FAIL missing $path"
    puts "pnr_check: failed"
    exit 1
  }
  return $path
}

proc read_text {path} {
  set channel [open [need_file $path]]
  set text [read $channel]
  close $channel
  return $text
}

set results $::env(RESULTS_DIR)
set reports $::env(REPORTS_DIR)
set logs $::env(LOG_DIR)

# Read the router's own count of violations
# The router reports a count after every pass, so the last one is the final figure.
set route_log [read_text $logs/5_2_route.log]
set counts [regexp -all -inline {Number of violations = ([0-9]+)} $route_log]
if {[llength $counts] == 0} {
  puts "pnr_check: FAIL no violation count in $logs/5_2_route.log"
  puts "pnr_check: failed"
  exit 1
}
set route_violations [lindex $counts end]
puts "pnr_check: router log, $route_violations DRC violations after the last pass"

# Count the violations left in the router's report
set drc_report [read_text $reports/5_route_drc.rpt]
set report_violations [regexp -all -line {^\s*violation type:} $drc_report]
puts "pnr_check: $reports/5_route_drc.rpt, $report_violations violations"
if {$route_violations != 0 || $report_violations != 0} {
  fail "router DRC violations remain"
}

# Require the flow's final report sections
set finish_report [read_text $reports/6_finish.rpt]
foreach section {"finish report_tns" "finish report_wns" "finish report_worst_slack"
                 "finish report_checks -path_delay max" "finish report_checks -path_delay min"} {
  if {[string first $section $finish_report] < 0} {
    puts "pnr_check: FAIL no section \"$section\" in $reports/6_finish.rpt"
    puts "pnr_check: failed"
    exit 1
  }
}

# Load the final layout with its extracted parasitics
need_file $results/6_final.odb
need_file $results/6_final.sdc
need_file $results/6_final.spef
load_design 6_final.odb 6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

# Count signal nets with pins to join but no wire
set unrouted 0
set block [ord::get_db_block]
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "pnr_check: $unrouted unrouted nets"
if {$unrouted != 0} {
  fail "$unrouted nets unrouted"
}

# Report setup and hold at each corner
if {![info exists ::env(CORNERS)] || [llength $::env(CORNERS)] == 0} {
  puts "pnr_check: FAIL CORNERS is not set"
  puts "pnr_check: failed"
  exit 1
}
foreach corner {WC BC} {
  if {[lsearch -exact $::env(CORNERS) $corner] < 0} {
    puts "pnr_check: FAIL corner $corner is not in CORNERS"
    puts "pnr_check: failed"
    exit 1
  }
  set scene [sta::find_scene $corner]
  set setup [sta::worst_slack_scene $scene max]
  set hold [sta::worst_slack_scene $scene min]
  set setup_tns [sta::total_negative_slack_scene_cmd $scene max]
  set hold_tns [sta::total_negative_slack_scene_cmd $scene min]
  puts [format "pnr_check: %s setup WNS %s ps TNS %s ps, hold WNS %s ps TNS %s ps" $corner \
    [sta::format_time $setup 1] [sta::format_time $setup_tns 1] \
    [sta::format_time $hold 1] [sta::format_time $hold_tns 1]]
  if {$setup < 0} {
    fail "$corner setup slack negative"
    report_checks -path_delay max -scenes $corner -group_path_count 5 -format short -digits 1
    report_checks -path_delay max -scenes $corner -group_path_count 10 -format end -digits 1
  }
  if {$hold < 0} {
    fail "$corner hold slack negative"
    report_checks -path_delay min -scenes $corner -group_path_count 5 -format short -digits 1
    report_checks -path_delay min -scenes $corner -group_path_count 10 -format end -digits 1
  }
}

# Check the crossings of a unit with two halves
# Every path from one half's clocks to the other's must end under the max delay of the
# constraints, and no hold check may cross between them.
set wr_clocks [get_clocks -quiet {wr_clk*}]
set rd_clocks [get_clocks -quiet {rd_clk*}]
if {[llength $wr_clocks] == 0 || [llength $rd_clocks] == 0} {
  puts "pnr_check: one clock domain, no crossing to check"
} else {
  foreach {direction from to} [list "write to read" $wr_clocks $rd_clocks \
                                   "read to write" $rd_clocks $wr_clocks] {
    set ends [find_timing_paths -from $from -to $to -path_delay max \
      -group_path_count 1000000 -endpoint_path_count 1]
    set outside 0
    set worst ""
    foreach end $ends {
      if {![$end is_path_delay]} {
        incr outside
        if {$outside <= 10} {
          puts "pnr_check: FAIL $direction crossing at [get_full_name [get_property $end endpoint]] has no max delay"
        }
      }
      set slack [get_property $end slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    set holds [find_timing_paths -from $from -to $to -path_delay min \
      -group_path_count 1000 -endpoint_path_count 1]
    if {[llength $ends] == 0} {
      fail "no $direction crossing found"
      continue
    }
    puts [format "pnr_check: %s, %d crossing endpoints, worst max delay slack %.1f ps, %d outside the max delay, %d hold checks" \
      $direction [llength $ends] $worst $outside [llength $holds]]
    if {$outside != 0} {
      fail "$outside $direction crossings without a max delay"
    }
    if {[llength $holds] != 0} {
      fail "[llength $holds] $direction crossings with a hold check"
    }
    if {$worst < 0} {
      fail "$direction crossing max delay slack negative"
    }
  }
}

# Give the verdict
if {[llength $failures] == 0} {
  puts "pnr_check: passed"
} else {
  puts "pnr_check: failed"
  exit 1
}
