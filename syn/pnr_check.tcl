# Layout report check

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

# Read the router's violation count
# Take the last count, because the router reports one after every pass.
set route_log [read_text $logs/5_2_route.log]
set counts [regexp -all -inline {Number of violations = ([0-9]+)} $route_log]
if {[llength $counts] == 0} {
  puts "pnr_check: FAIL no violation count in $logs/5_2_route.log"
  puts "pnr_check: failed"
  exit 1
}
set route_violations [lindex $counts end]
puts "pnr_check: router log, $route_violations DRC violations after the last pass"

# Count the DRC report's violations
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

# Load the final layout and parasitics
need_file $results/6_final.odb
need_file $results/6_final.sdc
need_file $results/6_final.spef
load_design 6_final.odb 6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]
set sdc_text [string map [list "\\\n" " "] [read_text $results/6_final.sdc]]

# Check the clocks
# A layout counts only at the clock period of the constraints, 2,220 ps.
foreach clock [all_clocks] {
  set period [get_property $clock period]
  if {abs($period - 2220.0) > 0.05} {
    fail "clock [get_name $clock] has a period of $period ps, not 2220 ps"
  }
}
if {[llength [all_clocks]] == 0} {
  fail "no clock in 6_final.sdc"
}
if {![check_setup -verbose -no_clock -loops]} {
  fail "an unclocked register or a combinational loop"
}

# Check both delays on every port
# The final constraints give one port a line with -min or -max. Clock outputs (the gated clocks
# of bn_pm) carry a clock instead.
set budgets [dict create]
foreach line [split $sdc_text "\n"] {
  if {![regexp {^set_(input|output)_delay .*\[get_ports \{([^\}]*)\}\]\s*$} $line -> kind names]} {
    continue
  }
  set bounds [regexp -all -inline -- {-min|-max} $line]
  if {[llength $bounds] == 0} {
    set bounds {-min -max}
  }
  foreach name $names {
    foreach bound $bounds {
      dict set budgets [string map {\\ ""} $name] $bound 1
    }
  }
}
set clock_sources {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_sources [string map {\\ ""} [get_full_name $source]]
  }
}
set ports 0
set short 0
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  set name [string map {\\ ""} [get_full_name $port]]
  if {$name in $clock_sources} {
    continue
  }
  incr ports
  if {![dict exists $budgets $name -min] || ![dict exists $budgets $name -max]} {
    incr short
    if {$short <= 10} {
      puts "pnr_check: FAIL port $name lacks a minimum or a maximum delay"
    }
  }
}
puts "pnr_check: $ports data ports, $short without both a minimum and a maximum delay"
if {$short != 0 || $ports == 0} {
  fail "$short ports without both delays"
}

# Count the unrouted signal nets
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

# Check the crossings between the clock domains
# Every path between the domains must end under a max delay, with no hold check and no
# negative slack. Reject a layout whose max delays exceed the crossing limit, because it ran
# with a longer limit than the constraints give.
set crossing_max 1750
set wr_clocks [get_clocks -quiet {wr_clk*}]
set rd_clocks [get_clocks -quiet {rd_clk*}]
set a_clocks [get_clocks -quiet clk_a]
set b_clocks [get_clocks -quiet clk_b]
set x_clocks [get_clocks -quiet clk_x]
set y_clocks [get_clocks -quiet clk_y]
if {[llength $wr_clocks] > 0 && [llength $rd_clocks] > 0} {
  set crossings [list "write to read" $wr_clocks $rd_clocks "read to write" $rd_clocks $wr_clocks]
} elseif {[llength $a_clocks] > 0 && [llength $b_clocks] > 0} {
  set crossings [list "A to B" $a_clocks $b_clocks "B to A" $b_clocks $a_clocks]
} elseif {[llength $x_clocks] > 0 && [llength $y_clocks] > 0} {
  # bn_owed crosses from the serving side to the requester side only
  set crossings [list "y to x" $y_clocks $x_clocks]
} else {
  set crossings {}
  puts "pnr_check: one clock domain, no crossing to check"
}

# Read the max delays of the final constraints
# The written file breaks a long command over lines ending in a backslash, and the value is
# its last word.
if {[llength $crossings] > 0} {
  set limits {}
  foreach line [split $sdc_text "\n"] {
    if {[string match "set_max_delay *" $line]} {
      set value [lindex [regexp -all -inline {\S+} $line] end]
      if {![string is double -strict $value]} {
        fail "unparsed max delay in 6_final.sdc: [string range $line 0 80]"
        continue
      }
      lappend limits $value
    }
  }
  if {[llength $limits] == 0} {
    fail "no max delay in 6_final.sdc"
  } else {
    set longest [tcl::mathfunc::max {*}$limits]
    puts [format "pnr_check: %d crossing max delays, the longest %.1f ps, limit %d ps" \
      [llength $limits] $longest $crossing_max]
    if {$longest > $crossing_max} {
      fail "a crossing max delay of $longest ps is over $crossing_max ps"
    }
  }
}

foreach {direction from to} $crossings {
  set ends [find_timing_paths -from $from -to $to -path_delay max \
    -group_path_count 1000000 -endpoint_path_count 1]
  if {[llength $ends] == 0} {
    fail "no $direction crossing found"
    continue
  }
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

# Give the verdict
if {[llength $failures] == 0} {
  puts "pnr_check: passed"
} else {
  puts "pnr_check: failed"
  exit 1
}
