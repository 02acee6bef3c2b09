# Per-unit cells and setup slack of the hierarchical netlist at the ASAP7 slow corner
if { ![info exists top] } {
  set top lnl_top_tester
}
if { ![info exists sdc] } {
  set sdc syn/lnl.sdc
}
if { ![info exists out] } {
  set out build/synth_hier
}

source syn/asap7_libs.tcl
foreach lib $libs {
  read_liberty $lib
}
read_verilog $out/$top.v
link_design $top
read_sdc $sdc

proc worst_setup {args} {
  set ends [find_timing_paths -path_delay max -group_path_count 1 {*}$args]
  if { [llength $ends] == 0 } {
    return "none"
  }
  return [format "%.0f" [get_property [lindex $ends 0] slack]]
}

# Hierarchical instances below a path, and the leaf cells under them
proc child_units {path} {
  set pattern [expr { $path eq "" ? "*" : "$path/*" }]
  set units {}
  foreach cell [get_cells -quiet $pattern] {
    if { [get_property $cell is_hierarchical] } {
      lappend units [get_full_name $cell]
    }
  }
  return [lsort $units]
}

proc leaf_cells {path} {
  set leaves {}
  foreach cell [get_cells -quiet $path/*] {
    if { [get_property $cell is_hierarchical] } {
      set leaves [concat $leaves [leaf_cells [get_full_name $cell]]]
    } else {
      lappend leaves $cell
    }
  }
  return $leaves
}

set registers {}
foreach cell [all_registers -cells] {
  dict set registers [get_full_name $cell] 1
}

# Every kept instance, depth first
proc all_units {path} {
  set units {}
  foreach unit [child_units $path] {
    lappend units $unit
    set units [concat $units [all_units $unit]]
  }
  return $units
}

set lines {}
lappend lines "corner: ASAP7 RVT SS, 0.63 V, 100 C, wire load none"
lappend lines "cells and worst setup slack to each unit's flops, units include what they hold"
lappend lines [format "%-44s %8s %8s %10s" unit cells flops "slack ps"]
foreach unit [all_units ""] {
  set leaves [leaf_cells $unit]
  set flops {}
  foreach cell $leaves {
    if { [dict exists $registers [get_full_name $cell]] } {
      lappend flops $cell
    }
  }
  set slack [expr { [llength $flops] ? [worst_setup -to $flops] : "none" }]
  lappend lines [format "%-44s %8d %8d %10s" $unit [llength $leaves] [llength $flops] $slack]
}

foreach clock [get_clocks *] {
  set name [get_name $clock]
  lappend lines "worst setup slack $name: [worst_setup -path_group $name] ps"
}

# Decoder loop: window flops through the decoder back to the window flops
set window [lsearch -inline -glob [all_units ""] {*u_bit_window}]
set decoder [lsearch -inline -glob [all_units ""] {*u_huffman_decoder}]
if { $window eq "" || $decoder eq "" } {
  error "bit window or Huffman decoder instance not found"
}
set window_regs {}
foreach cell [leaf_cells $window] {
  if { [dict exists $registers [get_full_name $cell]] } {
    lappend window_regs $cell
  }
}
set decoder_pins [get_pins $decoder/*]
lappend lines "decoder loop, window flops through the decoder to themselves:\
  [worst_setup -from $window_regs -through $decoder_pins -to $window_regs] ps"
report_checks -path_delay max -from $window_regs -through $decoder_pins -to $window_regs \
  -fields {slew cap fanout} -digits 1 > $out/decoder_loop.txt

# Pointer loop block, kept whole for layout: the first instance of that name is
# the build's wrapper
set block [lsearch -inline -glob [all_units ""] {*g_loop*u_decode_loop}]
if { $block eq "" } {
  error "pointer loop block instance not found"
}
set block_leaves [leaf_cells $block]
set block_regs {}
foreach cell $block_leaves {
  if { [dict exists $registers [get_full_name $cell]] } {
    lappend block_regs $cell
  }
}
set block_pins [get_pins $block/*]
lappend lines "pointer loop block $block: [llength $block_leaves] cells,\
  [llength $block_regs] flops"
lappend lines "pointer loop block, to its flops: [worst_setup -to $block_regs] ps"
lappend lines "pointer loop block, from its flops through its edge:\
  [worst_setup -from $block_regs -through $block_pins] ps"
report_checks -path_delay max -from $block_regs -through $block_pins -group_path_count 10 \
  -fields {slew cap fanout} -digits 1 > $out/block_edge.txt

report_checks -path_delay max -group_path_count 10 -fields {slew cap fanout} \
  -digits 1 > $out/setup_paths.txt

set summary [open $out/summary.txt w]
puts $summary [join $lines "\n"]
close $summary
puts [join $lines "\n"]

set worst [worst_setup]
if { $worst ne "none" && $worst < 0 } {
  error "setup not met at the slow corner, worst slack $worst ps"
}
