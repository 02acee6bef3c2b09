# Timing constraints of the in-field build, in picoseconds
set clk_period 3000

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
set_load 4.0 [all_outputs]

# AXI, APB and the safety manager all run on clk, as does the partition's scan-out
set clk_inputs [get_ports {
  rst_n arready rid[*] rdata[*] rresp[*] rlast rvalid
  psel penable pwrite paddr[*] pwdata[*] pstrb[*] pprot[*]
  sm_start scan_out[*]
}]
set_input_delay -clock clk -max 1000 $clk_inputs
set_input_delay -clock clk -min 100 $clk_inputs

set clk_outputs [get_ports {
  arid[*] araddr[*] arlen[*] arsize[*] arburst[*] arcache[*] arprot[*] arvalid rready
  prdata[*] pready pslverr irq
  sm_busy sm_done sm_pass sm_fail sm_error[*] sm_cycles[*]
  scan_in[*]
}]
set_output_delay -clock clk -max 1000 $clk_outputs
set_output_delay -clock clk -min -100 $clk_outputs

# The launch-on-shift scan-enable fall is a single-cycle path, as in the
# tester build, and the partition's tree gets half the period.
set_output_delay -clock clk -max 1500 [get_ports scan_enable]
set_output_delay -clock clk -min -100 [get_ports scan_enable]

# domain_clk leaves as the partition's clocks and carries no I/O delay here.
