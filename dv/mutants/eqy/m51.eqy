# m51: the capture descriptor register, which the mutant also loads on every
# load shift before the last. The capture clock reads it only with
# burst_start, which follows the last load shift, so we leave the sequencer's
# state, its shift decision and the descriptor path unmatched and let PDR find
# that invariant from the state that reset leaves. Every other register is
# matched. Undefined bits, such as the padding of the scan-enable stage copy
# past its last stage, read zero on both sides (setundef), so that PDR does
# not give the two sides different values for them. The wide records and the
# 256-bit outputs are each proved as one partition, because their bit slices
# would each carry the whole record mux.

[gold]
read_slang --no-synthesis-define gold/rtl/lnl_pkg.sv gold/rtl/lnl_session_if.sv gold/rtl/lnl_slice_if.sv gold/rtl/lnl_record_if.sv gold/rtl/lnl_expect_if.sv gold/rtl/lnl_capture_if.sv gold/rtl/lnl_unload_if.sv gold/rtl/lnl_tp_if.sv gold/rtl/lnl_clock_gate.sv gold/rtl/lnl_capture_clock.sv gold/rtl/lnl_scan_sequencer.sv eqy/lnl_scan_capture_pair.sv --top lnl_scan_capture_pair --allow-toplevel-iface-ports
hierarchy -top lnl_scan_capture_pair
proc
opt_clean
setundef -zero
sim -clock clk -reset rst -rstlen 2 -n 2 -w

[gate]
read_slang --no-synthesis-define gate/rtl/lnl_pkg.sv gate/rtl/lnl_session_if.sv gate/rtl/lnl_slice_if.sv gate/rtl/lnl_record_if.sv gate/rtl/lnl_expect_if.sv gate/rtl/lnl_capture_if.sv gate/rtl/lnl_unload_if.sv gate/rtl/lnl_tp_if.sv gate/rtl/lnl_clock_gate.sv gate/rtl/lnl_capture_clock.sv gate/rtl/lnl_scan_sequencer.sv eqy/lnl_scan_capture_pair.sv --top lnl_scan_capture_pair --allow-toplevel-iface-ports
hierarchy -top lnl_scan_capture_pair
proc
opt_clean
setundef -zero
sim -clock clk -reset rst -rstlen 2 -n 2 -w

[match *]
gold-nomatch u_scan_sequencer.state
gold-nomatch u_scan_sequencer.state_next
gold-nomatch u_scan_sequencer.decide
gold-nomatch u_scan_sequencer.shift_now
gold-nomatch u_scan_sequencer.stall_now
gold-nomatch u_scan_sequencer.desc_q
gold-nomatch u_scan_sequencer.burst_start_q
gold-nomatch cap.desc
gold-nomatch cap.burst_start
gold-nomatch u_capture_clock.start_slots
gold-nomatch u_scan_sequencer.cfg
gold-nomatch u_scan_sequencer.lbist_record

[partition *]
merge scan_in scan_in
merge unload.mask unload.mask
merge u_scan_sequencer.unload_record u_scan_sequencer.unload_record
merge u_scan_sequencer.load_record u_scan_sequencer.load_record

[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
xprop off
