# Ordering queue constraints

# Create the half clocks
# Declare each gated clock with the period and phase of its side's clock, because it leaves
# that side's clock gate.
set clk_period 2220
create_clock -name wr_clk -period $clk_period [get_ports wr_clk]
create_clock -name wr_clk_ing -period $clk_period [get_ports wr_clk_ing]
create_clock -name wr_clk_egr -period $clk_period [get_ports wr_clk_egr]
create_clock -name rd_clk -period $clk_period [get_ports rd_clk]
create_clock -name rd_clk_egr -period $clk_period [get_ports rd_clk_egr]

set wr_clocks [get_clocks {wr_clk wr_clk_ing wr_clk_egr}]
set rd_clocks [get_clocks {rd_clk rd_clk_egr}]

# Set the clock uncertainty
set_clock_uncertainty -setup 72 [all_clocks]
set_clock_uncertainty -hold 20 [all_clocks]

# Budget the ports
set input_max [expr {0.25 * $clk_period}]
set input_min [expr {0.01 * $clk_period}]
set output_max [expr {0.25 * $clk_period}]
set output_min [expr {-0.01 * $clk_period}]

# Sort the ports into the halves
# Stop on a port that fits neither half or both. Interface ports are flattened into names
# such as ing.valid, so the interface name is the prefix.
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

# Apply the budgets per half
# Reference them to a register of the half, because at the top the neighbouring registers
# sit on the same clock tree.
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

# Drive and load the ports
set_load 12 [all_outputs]
set_input_transition 50 [all_inputs]

# Collect the crossing registers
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

# List the write half receivers
set crossing_wr [bn_crossing_cells {
  u_*_rel_sync.* u_sent_sync.* u_hold_wr.u_sync_peer.*
}]

# List the read half receivers
set crossing_rd [bn_crossing_cells {
  u_*_pub_sync.* u_busy_sync.* u_hold_rd.u_sync_peer.*
  *_array.rdata*
}]

# Hold the crossings to 1,750 ps
# Every path between the halves ends at the first stage of a bn_sync or at the read register
# of a flop array, and is held as at the top level. The other clock's catch of a half's reset
# enters through a port named for the other half, so its input delay is on the clock it comes
# from. The fakeregfile data arrays have no arc from write clock to read data, so their
# crossing rests on the rule that no word is read before the count that publishes it has
# crossed.
set crossing_max 1750
set_max_delay -ignore_clock_latency -from $rd_clocks -to $crossing_wr $crossing_max
set_max_delay -ignore_clock_latency -from $wr_clocks -to $crossing_rd $crossing_max

# Skip hold on the same paths
# The two clock trees are unrelated, so a hold check between them has no meaning.
set_false_path -hold -from $rd_clocks -to $crossing_wr
set_false_path -hold -from $wr_clocks -to $crossing_rd
