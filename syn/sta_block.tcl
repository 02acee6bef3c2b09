# Cells, flops and setup slack of the pointer loop block alone at the ASAP7
# slow corner, with the port budgets of its layout SDC
if { ![info exists top] } {
  set top lnl_decode_loop_tester
}
if { ![info exists out] } {
  set out build/synth_block
}

source syn/asap7_libs.tcl
foreach lib $libs {
  read_liberty $lib
}
read_verilog $out/$top.v
link_design $top

# Clock, drive, load and port budgets of the block's layout
if { [string match *infield $top] } {
  read_sdc syn/pnr/infield/$top/$top.sdc
} else {
  read_sdc syn/pnr/tester/$top/$top.sdc
}

proc worst_setup {args} {
  set ends [find_timing_paths -path_delay max -group_path_count 1 {*}$args]
  if { [llength $ends] == 0 } {
    return "none"
  }
  return [format "%.0f" [get_property [lindex $ends 0] slack]]
}

set flops [all_registers -cells]
set window_regs [get_cells -quiet {u_decode_loop.u_bit_window.buffer* u_decode_loop.u_bit_window.count*}]
if { [llength $window_regs] == 0 } {
  error "window buffer and count flops not found"
}
set inputs [lsearch -all -inline -not [all_inputs] [get_ports clk]]

set lines {}
lappend lines "corner: ASAP7 RVT SS, 0.63 V, 100 C, wire load none"
lappend lines "block: $top"
lappend lines "cells: [llength [get_cells *]]"
lappend lines "flops: [llength $flops]"
set area 0.0
foreach cell [get_cells *] {
  set area [expr { $area + [get_property [get_property $cell liberty_cell] area] }]
}
lappend lines [format "cell area: %.0f um2" $area]
lappend lines "worst setup slack clk: [worst_setup -path_group clk] ps"
lappend lines "decoder loop, window to window: [worst_setup -from $window_regs -to $window_regs] ps"
lappend lines "flop to flop: [worst_setup -from $flops -to $flops] ps"
lappend lines "inputs to flops: [worst_setup -from $inputs -to $flops] ps"
lappend lines "flops to outputs: [worst_setup -from $flops -to [all_outputs]] ps"
lappend lines "inputs to outputs: [worst_setup -from $inputs -to [all_outputs]] ps"
lappend lines "window to error_valid: [worst_setup -from $window_regs -to [get_ports error_valid]] ps"

report_checks -path_delay max -from $window_regs -to $window_regs \
  -fields {slew cap fanout} -digits 1 > $out/decoder_loop.txt
report_checks -path_delay max -group_path_count 20 -format end > $out/endpoints.txt
report_checks -path_delay max -to [all_outputs] -group_path_count 10 \
  -fields {slew cap fanout} -digits 1 > $out/output_paths.txt

set summary [open $out/summary.txt w]
puts $summary [join $lines "\n"]
close $summary
puts [join $lines "\n"]

set worst [worst_setup]
if { $worst ne "none" && $worst < 0 } {
  error "setup not met at the slow corner, worst slack $worst ps"
}
