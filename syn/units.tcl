# Cells and flops per unit instance

yosys -import

# Take the output folder from UNITS_DIR
set out_dir [expr {[info exists ::env(UNITS_DIR)] ? $::env(UNITS_DIR) : "build/syn/units"}]
file mkdir $out_dir

# Map each instance to its unit
set types [dict create]
set units {
  bn_rx u_rx_a u_rx_b bn_xlat u_xlat_a u_xlat_b bn_ord u_ord_ab u_ord_ba
  bn_npt u_npt_ab u_npt_ba bn_tx u_tx_a u_tx_b bn_regs u_regs_a u_regs_b bn_owed u_owed_a u_owed_b
  bn_pm u_pm_a u_pm_b
}

foreach {type a b} $units {
  dict set types $a $type
  dict set types $b $type
}

# Declare the platform cells as black boxes
set stubs [open $out_dir/stubs.v w]
puts $stubs {
module ICGx1_ASAP7_75t_R (input CLK, input ENA, input SE, output GCLK);
endmodule
module fakeram7_256x256 (input clk, input ce_in, input we_in, input [7:0] addr_in,
                         input [255:0] wd_in, output [255:0] rd_out);
endmodule
module fakeram7_64x256 (input clk, input ce_in, input we_in, input [5:0] addr_in,
                        input [255:0] wd_in, output [255:0] rd_out);
endmodule
module fakeram7_256x32 (input clk, input ce_in, input we_in, input [7:0] addr_in,
                        input [31:0] wd_in, output [31:0] rd_out);
endmodule
module fakeregfile_64x64 (input wclk, input wen_in, input [5:0] waddr_in, input [63:0] wdata_in,
                          input [63:0] wmask_in, input rclk, input ren_in, input [5:0] raddr_in,
                          output [63:0] rdata_out);
endmodule
}
close $stubs
read_verilog -lib $out_dir/stubs.v

# Read and map the design with its hierarchy
# The cells are generic Yosys gates, not ASAP7 cells, and the flops are counted in bits.
puts "units: reading bn_top"
read_slang -D SYNTHESIS --keep-hierarchy --top bn_top -f rtl/bn_top.f
hierarchy -top bn_top
puts "units: generic synthesis, no flattening"
synth -top bn_top
tee -q -o $out_dir/stat.txt stat -hierarchy

# Read each instance's totals, which include its submodules
proc unit_counts {lines module} {
  set cells 0
  set flops 0
  set macros 0
  set inside 0
  foreach line $lines {
    if {[regexp {^=== (.+) ===} $line -> name]} {
      set inside [expr {$name eq $module}]
    } elseif {$inside && [regexp {^\s+(\d+)\s+\S+\s+cells$} $line -> count]} {
      set cells $count
    } elseif {$inside && [regexp {^\s+(\d+)\s+\S+\s+\$_\S*DFF\S*$} $line -> count]} {
      incr flops $count
    } elseif {$inside && [regexp {^\s+(\d+)\s+\S+\s+fake(ram|regfile)\S+$} $line -> count]} {
      incr macros $count
    }
  }
  if {$cells == 0} {
    error "units: no statistics for $module"
  }
  return [list $cells $flops $macros]
}

set fh [open $out_dir/stat.txt]
set lines [split [read $fh] "\n"]
close $fh

# Count the ASAP7 flops and macros by instance prefix
# UNITS_NETLIST names the flattened netlist of make synth, whose instance names keep the unit.
set asap7 [dict create]
if {[info exists ::env(UNITS_NETLIST)]} {
  puts "units: reading $::env(UNITS_NETLIST)"
  set fh [open $::env(UNITS_NETLIST)]
  while {[gets $fh line] >= 0} {
    if {![regexp {^  (DFF|fakeram|fakeregfile)\S* (\S+)} $line -> kind name]} {
      continue
    }
    set kind [expr {$kind eq "DFF" ? "flops" : "macros"}]
    if {![regexp {^\\(u_[a-z_]+)\.} $name -> inst]} {
      set inst unnamed
    }
    dict incr asap7 $kind,$inst
    dict incr asap7 $kind,bn_top
  }
  close $fh
}

proc asap7_count {asap7 kind inst} {
  if {[dict size $asap7] == 0} {
    return "-"
  }
  return [expr {[dict exists $asap7 $kind,$inst] ? [dict get $asap7 $kind,$inst] : 0}]
}

# Write the table
set table [open $out_dir/units.txt w]
puts $table [format "%-10s %10s %10s %8s %12s %12s" instance cells flops macros "asap7 flops" \
  "asap7 macros"]
foreach inst [concat {*}[lmap {type a b} $units {list $a $b}] bn_top] {
  set module [expr {$inst eq "bn_top" ? "bn_top" : "[dict get $types $inst]\$bn_top.$inst"}]
  lassign [unit_counts $lines $module] cells flops macros
  set row [format "%-10s %10d %10d %8d %12s %12s" $inst $cells $flops $macros \
    [asap7_count $asap7 flops $inst] [asap7_count $asap7 macros $inst]]
  puts $table $row
  puts "units: $row"
}
close $table
puts "units: table in $out_dir/units.txt"
