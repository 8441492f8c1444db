# Ordering queue timing constraints

# Write and read half clocks, 450 MHz each
# The gated clocks come out of each side's clock gates on that side's clock, so they are
# declared with the same period and phase and timed synchronously with it.
set clk_period 2220
create_clock -name wr_clk -period $clk_period [get_ports wr_clk]
create_clock -name wr_clk_ing -period $clk_period [get_ports wr_clk_ing]
create_clock -name wr_clk_egr -period $clk_period [get_ports wr_clk_egr]
create_clock -name rd_clk -period $clk_period [get_ports rd_clk]
create_clock -name rd_clk_egr -period $clk_period [get_ports rd_clk_egr]

set wr_clocks [get_clocks {wr_clk wr_clk_ing wr_clk_egr}]
set rd_clocks [get_clocks {rd_clk rd_clk_egr}]

# Port budgets, as for a one-clock unit laid out alone
set input_max [expr {0.25 * $clk_period}]
set input_min [expr {0.01 * $clk_period}]
set output_max [expr {0.25 * $clk_period}]
set output_min [expr {-0.01 * $clk_period}]

# Sort the ports into the two halves
# Interface ports are flattened into names such as ing.valid, so the interface name is the
# prefix. A port that fits neither half, or both, stops the run.
set half_prefixes {
  wr {wr_ ing. ing_ hdr_in. hdr_in_ cpl_npt. cpl_npt_ cpl_regs. cpl_regs_}
  rd {rd_ p_out. p_out_ np_out. np_out_ cpl_out. cpl_out_ egr. egr_ alloc. alloc_
      int_rd_slot. int_rd_slot_}
}
set clock_ports {wr_clk wr_clk_ing wr_clk_egr rd_clk rd_clk_egr}

proc bn_port_half {name} {
  global half_prefixes
  set halves {}
  dict for {half prefixes} $half_prefixes {
    foreach prefix $prefixes {
      if {[string first $prefix $name] == 0} {
        lappend halves $half
        break
      }
    }
  }
  if {[llength $halves] != 1} {
    error "ord constraints: port $name belongs to [llength $halves] halves"
  }
  return [lindex $halves 0]
}

set ports [dict create wr_in {} wr_out {} rd_in {} rd_out {}]
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {[lsearch -exact $clock_ports $name] < 0} {
    dict lappend ports [bn_port_half $name]_in $port
  }
}
foreach port [all_outputs] {
  dict lappend ports [bn_port_half [get_full_name $port]]_out $port
}

# Apply the budgets against each half's own clock
# They are taken from the clock at one of the half's registers, because at the top the
# neighbouring registers sit at the ends of the same clock tree.
foreach half {wr rd} {
  set inputs [dict get $ports ${half}_in]
  set outputs [dict get $ports ${half}_out]
  if {[llength $inputs] == 0 || [llength $outputs] == 0} {
    error "ord constraints: no input or no output port in the $half half"
  }
  set reference [lindex [all_registers -clock_pins -clock [get_clocks ${half}_clk]] 0]
  if {$reference eq ""} {
    error "ord constraints: no register on ${half}_clk to reference the port budgets to"
  }
  set_input_delay -clock ${half}_clk -reference_pin $reference -max $input_max $inputs
  set_input_delay -clock ${half}_clk -reference_pin $reference -min $input_min $inputs
  set_output_delay -clock ${half}_clk -reference_pin $reference -max $output_max $outputs
  set_output_delay -clock ${half}_clk -reference_pin $reference -min $output_min $outputs
}

# Collect the crossing registers of one half, and stop if a name no longer matches
proc bn_crossing_cells {patterns} {
  set cells {}
  foreach pattern $patterns {
    set matched [get_cells -quiet $pattern]
    if {[llength $matched] == 0} {
      error "ord constraints: no register matches $pattern"
    }
    set cells [concat $cells $matched]
  }
  return $cells
}

# Receivers in the write half: the released and sent counts and the read half's hold state
# and reset
set crossing_wr [bn_crossing_cells {
  u_*_rel_sync.* u_sent_sync.* u_hold_wr.u_sync_peer.* u_hold_wr.u_catch_peer_rst.*
}]

# Receivers in the read half: the published counts, the busy level, the write half's hold
# state and the read registers of the dual-clock arrays
set crossing_rd [bn_crossing_cells {
  u_*_pub_sync.* u_busy_sync.* u_hold_rd.u_sync_peer.* u_hold_rd.u_catch_peer_rst.*
  *_array.rdata*
}]

# Clock domain crossings
# The halves run on the clocks of two controllers with no fixed phase. Every path between
# them ends at the first stage of a bn_sync (a Gray-coded count or a level), at the set
# chain of the bn_rst_catch that catches the other half's reset and the first stage after
# it, or at the read register of a dual-clock flop array. These paths are held to one period
# of data path delay, without clock latency, as at the top level. A Gray count then changes
# at its receiver one bit at a time, and array data have settled before the published count
# that releases their read has passed the receiver's two synchronizer stages.
# The P and Cpl data arrays are fakeregfile_64x64 macros, whose write pins are timed on the
# write half's gated clocks and whose read pins on the read half's. The macro has no timing
# arc from its write clock to its read data, so the crossing inside it is not a timing path
# and rests on the same rule: no word is read before the count that publishes it has crossed.
set_max_delay -ignore_clock_latency -from $rd_clocks -to $crossing_wr $clk_period
set_max_delay -ignore_clock_latency -from $wr_clocks -to $crossing_rd $clk_period

# Skip hold on the same paths
# The two clock trees are unrelated, so a hold check between them has no meaning.
set_false_path -hold -from $rd_clocks -to $crossing_wr
set_false_path -hold -from $wr_clocks -to $crossing_rd
