# Unbounded proofs at full width: four domains, up to four pulses each and a
# gap of up to 15 cycles. requests: no pulse without a request. count: exact
# pulses per burst, LOC domains one at a time in order with the gap between
# them, LOS domains together. progress: a burst ends within 61 cycles.
# ending: burst_ending is high exactly in the cycle before a burst's last
# pulse, and the burst is done with that pulse.
# SYNTHESIS stays undefined, so the latch model of lnl_clock_gate is read.
[tasks]
requests
count
progress
ending

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --no-synthesis-define lnl_pkg.sv lnl_capture_if.sv lnl_clock_gate.sv lnl_capture_clock.sv lnl_capture_clock_formal_chk.sv lnl_capture_clock_formal.sv --top lnl_capture_clock_formal
prep -top lnl_capture_clock_formal
delete c:*u_formal_chk.a_*
requests: delete c:a_burst_count c:a_count_bound c:a_loc_one_domain c:a_loc_order c:a_loc_gap c:a_los_together c:a_back_to_back c:a_burst_ends c:a_ending_next c:a_ending_seen c:a_ending_done
count: delete c:a_follow_clk c:a_shift_all c:a_quiet c:a_follow_in_reset c:a_burst_ends c:a_ending_next c:a_ending_seen c:a_ending_done
progress: delete c:a_follow_clk c:a_shift_all c:a_quiet c:a_follow_in_reset c:a_burst_count c:a_count_bound c:a_loc_one_domain c:a_loc_order c:a_loc_gap c:a_los_together c:a_back_to_back c:a_ending_next c:a_ending_seen c:a_ending_done
ending: delete c:a_follow_clk c:a_shift_all c:a_quiet c:a_follow_in_reset c:a_burst_count c:a_count_bound c:a_loc_one_domain c:a_loc_order c:a_loc_gap c:a_los_together c:a_back_to_back c:a_burst_ends

[files]
rtl/lnl_pkg.sv
rtl/lnl_capture_if.sv
rtl/lnl_clock_gate.sv
rtl/lnl_capture_clock.sv
rtl/chk/lnl_capture_clock_formal_chk.sv
formal/lnl_capture_clock_formal.sv
