# m56: lowest_slot's default, which no reachable state reads. Both sides start
# from the state that reset leaves, only the ports are matched, and PDR proves
# the outputs equal for every input sequence from there.

[gold]
read_slang --no-synthesis-define gold/rtl/lnl_pkg.sv gold/rtl/lnl_capture_if.sv gold/rtl/lnl_clock_gate.sv gold/rtl/lnl_capture_clock.sv --allow-toplevel-iface-ports --top lnl_capture_clock
prep -top lnl_capture_clock
sim -clock clk -reset rst -rstlen 2 -n 2 -w

[gate]
read_slang --no-synthesis-define gate/rtl/lnl_pkg.sv gate/rtl/lnl_capture_if.sv gate/rtl/lnl_clock_gate.sv gate/rtl/lnl_capture_clock.sv --allow-toplevel-iface-ports --top lnl_capture_clock
prep -top lnl_capture_clock
sim -clock clk -reset rst -rstlen 2 -n 2 -w

[match *]
final-gold-match clk
final-gold-match rst
final-gold-match cap.burst_start
final-gold-match cap.desc
final-gold-match cap.gated
final-gold-match cap.halt
final-gold-match cap.shift
final-gold-match cap.pulse
final-gold-match cap.burst_done
final-gold-match domain_clk
gold-nomatch *

[strategy pdr]
use sby
engine abc pdr
xprop off
