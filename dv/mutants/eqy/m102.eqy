# m102, second half: group_cell without its reset. The former reads group_cell
# only for a continue entry, and m102.sby proves that the controller forms one
# only after a group command has been pushed since reset, which loads
# group_cell on both sides. The wrapper gives the former only such stage
# sequences. Both sides start from the state that reset leaves, the ports and
# the literal register, which has no reset, are matched, and PDR proves the
# outputs equal for every input sequence from there. The out-of-range reads of
# the dictionary and literal selects read zero on both sides (chtype), because
# the AIGER export takes no x bits.

[gold]
read_slang --no-synthesis-define gold/rtl/lnl_pkg.sv gold/rtl/lnl_profile_if.sv gold/rtl/lnl_command_former.sv eqy/lnl_command_former_legal.sv --top lnl_command_former_legal --allow-toplevel-iface-ports
prep -top lnl_command_former_legal
sim -clock clk -reset rst -rstlen 2 -n 2 -w
chtype -map $shiftx $shift

[gate]
read_slang --no-synthesis-define gate/rtl/lnl_pkg.sv gate/rtl/lnl_profile_if.sv gate/rtl/lnl_command_former.sv eqy/lnl_command_former_legal.sv --top lnl_command_former_legal --allow-toplevel-iface-ports
prep -top lnl_command_former_legal
sim -clock clk -reset rst -rstlen 2 -n 2 -w
chtype -map $shiftx $shift

[match *]
final-gold-match clk
final-gold-match rst
final-gold-match stage_in
final-gold-match prof.*
final-gold-match cmd_push
final-gold-match cmd_data
final-gold-match literal_push
final-gold-match literal_data
final-gold-match u_former.literal_bits
gold-nomatch *

# The literal register has no reset, so PDR would start the two sides from
# different values. It holds the same logic on both sides and only SAT
# induction, which takes the matched register as equal, is used for it.
[strategy sat]
use sat
depth 1
pin lnl_command_former_legal.u_former.literal_bits

[strategy pdr]
use sby
engine abc pdr
xprop off
