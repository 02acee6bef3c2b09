# Timing constraints of the tester build, in picoseconds
set clk_period 3000
set tck_period 10000

create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name tck -period $tck_period [get_ports tck]
set_clock_uncertainty 50 [get_clocks {clk tck}]

# clk and tck meet only in the TAP handshake. Request and acknowledge cross
# through two-stage synchronizers, and the data beside each stays stable while
# its strobe is high, so no path between the two clocks is timed.
set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks tck]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
set_load 4.0 [all_outputs]

# Tester channels, reset and the partition's scan-out
set clk_inputs [get_ports {rst_n chan_in[*] scan_out[*]}]
set_input_delay -clock clk -max 1000 $clk_inputs
set_input_delay -clock clk -min 100 $clk_inputs

# Responses and scan-in
set clk_outputs [get_ports {chan_out[*] scan_in[*]}]
set_output_delay -clock clk -max 1000 $clk_outputs
set_output_delay -clock clk -min -100 $clk_outputs

# In launch-on-shift the scan-enable fall leaves its flop at the launch edge
# and must cross the partition's scan-enable tree before the capture edge one
# period later. It therefore stays a single-cycle path with no multicycle
# relaxation, and the tree gets half the period as its own output delay.
set_output_delay -clock clk -max 1500 [get_ports scan_enable]
set_output_delay -clock clk -min -100 [get_ports scan_enable]

# TAP pins, sampled on the rising and driven on the falling edge of tck
set tck_inputs [get_ports {tms tdi trst_n}]
set_input_delay -clock tck -max 3000 $tck_inputs
set_input_delay -clock tck -min 500 $tck_inputs
set_output_delay -clock tck -max 3000 [get_ports tdo]
set_output_delay -clock tck -min -500 [get_ports tdo]

# domain_clk leaves as the partition's clocks, gated copies of clk, so it is
# timed as a clock at the partition and carries no I/O delay here.
