# Decoder loop slack of the window and decoder alone at the ASAP7 slow corner
# LNL_BUILD_DIR moves the output, as it does for the simulations
if { [info exists ::env(LNL_BUILD_DIR)] } {
  set out $::env(LNL_BUILD_DIR)/synth_decoder
} else {
  set out build/synth_decoder
}
set top lnl_decoder_syn_top
source syn/asap7_libs.tcl
foreach lib $libs {
  read_liberty $lib
}
read_verilog $out/$top.v
link_design $top

# Same clock, drive and load as the tester build
create_clock -name clk -period 3000 [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
set_load 4.0 [all_outputs]
# The reset is left unbuffered before placement, so only data pins are timed
set data_inputs [get_ports {start_in word_data_in* word_avail_in* op_in* go_in mode_in*
  blocks_left_in* room_in profile_in* table_in*}]
set_input_delay -clock clk -max 1000 $data_inputs
set_input_delay -clock clk -min 100 $data_inputs
set_output_delay -clock clk -max 1000 [all_outputs]
set_output_delay -clock clk -min -100 [all_outputs]

proc worst_setup {args} {
  set ends [find_timing_paths -path_delay max -group_path_count 1 {*}$args]
  if { [llength $ends] == 0 } {
    return "none"
  }
  return [format "%.0f" [get_property [lindex $ends 0] slack]]
}

set window_regs [get_cells -quiet {u_bit_window.buffer* u_bit_window.count*}]
if { [llength $window_regs] == 0 } {
  error "window buffer and count flops not found"
}

set lines {}
lappend lines "corner: ASAP7 RVT SS, 0.63 V, 100 C, wire load none"
lappend lines "cells: [llength [get_cells *]]"
lappend lines "flops: [llength [all_registers]]"
set area 0.0
foreach cell [get_cells *] {
  set area [expr { $area + [get_property [get_property $cell liberty_cell] area] }]
}
lappend lines [format "cell area: %.0f um2" $area]
lappend lines "worst setup slack clk: [worst_setup -path_group clk] ps"
lappend lines "decoder loop, window to window: [worst_setup -from $window_regs -to $window_regs] ps"
lappend lines "window to any endpoint: [worst_setup -from $window_regs] ps"

report_checks -path_delay max -from $window_regs -to $window_regs \
  -fields {slew cap fanout} -digits 1 > $out/decoder_loop.txt
report_checks -path_delay max -from $window_regs -group_path_count 5 -format end \
  >> $out/decoder_loop.txt

set summary [open $out/summary.txt w]
puts $summary [join $lines "\n"]
close $summary
puts [join $lines "\n"]

set worst [worst_setup]
if { $worst ne "none" && $worst < 0 } {
  error "setup not met at the slow corner, worst slack $worst ps"
}
