# Cells, flops and setup slack of the pointer loop block alone at the ASAP7
# slow corner, with budgets on its inputs and outputs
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

# Clock, drive and load of the builds
set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
set_load 4.0 [all_outputs]

# Budgets. Inputs that leave a flop or a short mux in the top get a third of
# the period, the queue pops the half that the consumers' pop logic needs.
# Outputs that leave a flop here get a third for the top's own logic, and the
# outputs formed in the loop keep the half of the period the block is given.
set data_inputs [get_ports {start stop lbist_patterns* static_mask* word_data* word_avail*
  profile_source* profile_activated swap_ok}]
set pop_inputs [get_ports {cmd_pop rec_pop expect_pop}]
set_input_delay -clock clk -max 1000 $data_inputs
set_input_delay -clock clk -max 1500 $pop_inputs
set_input_delay -clock clk -min 100 [concat $data_inputs $pop_inputs]
set registered_outputs [get_ports {stage* cmd_count* rec_count* expect_count*}]
set loop_outputs [get_ports {word_room* starved swap_req rec_push rec_data* header_accept
  expect_push expect_data* error_valid error_code*}]
set_output_delay -clock clk -max 2000 $registered_outputs
set_output_delay -clock clk -max 1500 $loop_outputs
set_output_delay -clock clk -min -100 [concat $registered_outputs $loop_outputs]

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
