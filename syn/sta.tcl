# Setup timing of a flat synthesized build at the ASAP7 slow corner
if { ![info exists top] } {
  set top lnl_top_tester
}
if { ![info exists sdc] } {
  set sdc syn/lnl.sdc
}
if { ![info exists out] } {
  set out build/synth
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

# Full reports
check_setup -verbose > $out/check_setup.txt

# Every port but the domain clocks carries input or output delays
set check [open $out/check_setup.txt]
foreach line [split [read $check] "\n"] {
  if { [regexp {^\s+(\S+)} $line -> name] && ![string match {domain_clk\[*\]} $name] } {
    error "unconstrained or unclocked: $name"
  }
}
close $check
report_checks -path_delay max -group_path_count 10 -fields {slew cap fanout} \
  -digits 1 > $out/setup_paths.txt
report_checks -path_delay max -group_path_count 10 -format end > $out/setup_ends.txt

# Summary
set lines {}
lappend lines "corner: ASAP7 RVT SS, 0.63 V, 100 C, wire load none"
lappend lines "cells: [llength [get_cells *]]"
lappend lines "flops and latches: [llength [all_registers]]"
set area 0.0
set macros 0
set clock_gates 0
foreach cell [get_cells *] {
  set area [expr { $area + [get_property [get_property $cell liberty_cell] area] }]
  set ref [get_property $cell ref_name]
  if { [string match fakeregfile* $ref] } {
    incr macros
  } elseif { [string match ICG* $ref] } {
    incr clock_gates
  }
}
lappend lines [format "cell area: %.0f um2" $area]
lappend lines "register-file macros: $macros"
lappend lines "clock-gate cells: $clock_gates"

foreach clock [get_clocks *] {
  set name [get_name $clock]
  lappend lines "worst setup slack $name: [worst_setup -path_group $name] ps"
}
lappend lines "worst recovery slack: [worst_setup -path_group asynchronous] ps"

# Decoder loop. The decoder holds no state, so every path from the window's
# flops back to them runs through it.
set register_names {}
foreach cell [all_registers -cells] {
  dict set register_names [get_full_name $cell] 1
}
set window_regs {}
foreach cell [get_cells -quiet u_core.g_loop_*.u_bit_window.*] {
  if { [dict exists $register_names [get_full_name $cell]] } {
    lappend window_regs $cell
  }
}
if { [llength $window_regs] == 0 } {
  error "bit window flops not found"
}
set controller_regs [get_cells -quiet u_core.g_loop_*.u_decode_controller.*]
if { [llength $controller_regs] == 0 } {
  error "decode controller cells not found"
}
lappend lines "decoder loop, window flops through the decoder to themselves:\
  [worst_setup -from $window_regs -to $window_regs] ps"
lappend lines "decoder loop, window to decode controller:\
  [worst_setup -from $window_regs -to $controller_regs] ps"
report_checks -path_delay max -from $window_regs -to $window_regs \
  -fields {slew cap fanout} -digits 1 > $out/decoder_loop.txt
report_checks -path_delay max -from $window_regs -to $controller_regs \
  -fields {slew cap fanout} -digits 1 >> $out/decoder_loop.txt
lappend lines "scan_enable port: [worst_setup -to [get_ports scan_enable]] ps"

# Assembler placement: the command FIFO head and the PRPG through the block
# merge into the ping-pong slots and the last-slice register
set placement_regs {}
foreach cell [all_registers -cells] {
  set name [get_full_name $cell]
  if { [string match u_core.u_slice_assembler.slot_data* $name]
       || [string match u_core.u_slice_assembler.last_slice* $name] } {
    lappend placement_regs $cell
  }
}
if { [llength $placement_regs] == 0 } {
  error "assembler slot and last-slice flops not found"
}
lappend lines "assembler placement, into the slots and the last-slice register:\
  [worst_setup -to $placement_regs] ps"
report_checks -path_delay max -to $placement_regs -fields {slew cap fanout} -digits 1 \
  > $out/assembler_placement.txt

# Units named from their flops: instances of the top, of u_core and of the
# pointer loop block. Flops named after an interface signal (reg_bus,
# u_core.unload) are left out here.
set units {}
foreach name [dict keys $register_names] {
  set parts [split $name .]
  if { [llength $parts] > 5 && [string match g_loop_* [lindex $parts 1]] } {
    set unit [join [lrange $parts 0 4] .]
  } elseif { [llength $parts] > 2 && [lindex $parts 0] eq "u_core" } {
    set unit [join [lrange $parts 0 1] .]
  } elseif { [llength $parts] > 1 && [lindex $parts 0] ne "u_core" } {
    set unit [lindex $parts 0]
  } else {
    continue
  }
  if { [string match u_* [lindex [split $unit .] end]] } {
    dict set units $unit 1
  }
}
foreach unit [lsort [dict keys $units]] {
  lappend lines "  endpoints in $unit: [worst_setup -to [get_cells $unit.*]] ps"
}

set summary [open $out/summary.txt w]
puts $summary [join $lines "\n"]
close $summary
report_checks -path_delay max -path_group clk -group_path_count 10 -format end \
  > $out/setup_ends_clk.txt

puts [join $lines "\n"]
puts ""
puts "Top setup endpoints of clk"
report_checks -path_delay max -path_group clk -group_path_count 10 -format end

set worst [worst_setup]
if { $worst ne "none" && $worst < 0 } {
  error "setup not met at the slow corner, worst slack $worst ps"
}
