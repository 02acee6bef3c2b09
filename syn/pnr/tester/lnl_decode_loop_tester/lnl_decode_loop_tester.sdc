# Timing constraints of the tester build's decode loop block, in picoseconds.
# Each port's delay is the share of the period that the logic on the other
# side of the edge, in the top, takes.
set clk_period 3000

create_clock -name clk -period $clk_period [get_ports clk]

# Flops of the top. The top's clock-tree synthesis balances this block's own
# tree, so they see the clock about when the block's flops do. The first
# layout put the block's insertion delay at about 150 ps at the fast corner
# and 300 ps at the slow one. We take 130 ps, so that hold across the edge is
# never optimistic. Input setup is then optimistic by up to 170 ps at the slow
# corner, and the top's timing against the block's abstract checks it.
create_clock -name clk_top -period $clk_period
set_clock_latency 130 [get_clocks clk_top]

# Period jitter does not enter a same-edge hold check, so hold keeps only
# 20 ps for skew between the two trees.
set_clock_uncertainty -setup 50 [get_clocks {clk clk_top}]
set_clock_uncertainty -hold 20 [get_clocks {clk clk_top}]

# The top's clock tree drives the clock pin
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

proc budget { direction max min patterns } {
  set ports [get_ports -quiet $patterns]
  if { [llength $ports] == 0 } {
    error "no block port matches $patterns"
  }
  set_${direction}_delay -clock clk_top -max $max $ports
  set_${direction}_delay -clock clk_top -min $min $ports
  foreach port $ports {
    dict set ::lnl_budgeted [get_full_name $port] 1
  }
}
set ::lnl_budgeted {}

# From registers in the top
# Session controls, configuration, the stream FIFO's head, the shadow
# profile and its ready flag all leave flops of the top. They need clock to
# output and a wire across the top (600 ps).
budget input 600 50 {start stop lbist_patterns[*] static_mask[*]}
budget input 600 50 {word_data[*] word_avail[*]}
budget input 600 50 {profile_source[*] profile_activated swap_ok}

# The synchronized reset reaches every flop of the core through its buffer
# tree in the top (900 ps).
budget input 900 50 {rst}

# The queue pops are decided in the cycle by the slice assembler and the scan
# sequencer, after their own state decode (1500 ps).
budget input 1500 50 {cmd_pop rec_pop expect_pop}

# Into logic of the top
# Each output must hold for 20 ps, the hold time of the top's capturing flops
# at the fast corner with some room.
# The formation stage and the queue counts leave flops of the block. The
# queues behind them write the register-file macro or the head flops, and
# the consumers compare the counts (1200 ps).
budget output 1200 -20 {stage[*] rec_push rec_data[*] header_accept expect_push expect_data[*]}
budget output 1200 -20 {cmd_count[*] rec_count[*] expect_count[*]}

# The window's room steers the stream FIFO's pop and head muxes (1200 ps),
# and the swap request steers the profile bank select and its lock (1000 ps).
budget output 1200 -20 {word_room[*]}
budget output 1000 -20 {swap_req}

# The decode error leaves the decoder unregistered and stops the session
# controller and its cycle count in the same cycle, so both sides share the
# period. The session controller's stop and count-enable logic takes about
# 350 ps after synthesis (make synth), and with the wire across the top we
# give it 700 ps.
budget output 700 -20 {error_valid error_code[*]}

# Every port but the clock has a budget
foreach port [get_ports *] {
  set name [get_full_name $port]
  if { $name ne "clk" && ![dict exists $::lnl_budgeted $name] } {
    error "block port $name has no budget"
  }
}
