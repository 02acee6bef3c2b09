# m102: group_cell without its reset. A continuation reads group_cell, and it
# only follows a group command that the former has taken: group_left turns
# nonzero only with a group row, whose command is pushed in the next cycle,
# and when a decode error drops that push the controller parks in ST_IDLE
# until a session start, which clears group_left. Both sides start from the
# state that reset leaves, the controller and former with free decoder, profile
# and queue pops. The ports and the stage and literal data registers, which
# have no reset, are matched and the control state is not, and PDR is to prove
# the former's outputs equal for every input sequence from there. It has not
# decided within 10 minutes, so the row is not recorded as equivalent.

[gold]
read_slang --no-synthesis-define gold/rtl/lnl_pkg.sv gold/rtl/lnl_dec_if.sv gold/rtl/lnl_profile_if.sv gold/rtl/lnl_session_if.sv gold/rtl/lnl_decode_controller.sv gold/rtl/lnl_command_former.sv eqy/lnl_decode_former_pair.sv --top lnl_decode_former_pair --allow-toplevel-iface-ports
prep -top lnl_decode_former_pair
sim -clock clk -reset rst -rstlen 2 -n 2 -w

[gate]
read_slang --no-synthesis-define gate/rtl/lnl_pkg.sv gate/rtl/lnl_dec_if.sv gate/rtl/lnl_profile_if.sv gate/rtl/lnl_session_if.sv gate/rtl/lnl_decode_controller.sv gate/rtl/lnl_command_former.sv eqy/lnl_decode_former_pair.sv --top lnl_decode_former_pair --allow-toplevel-iface-ports
prep -top lnl_decode_former_pair
sim -clock clk -reset rst -rstlen 2 -n 2 -w

[match *]
final-gold-match clk
final-gold-match rst
final-gold-match static_mask
final-gold-match cmd_pop
final-gold-match rec_pop
final-gold-match expect_pop
final-gold-match session.*
final-gold-match dec.*
final-gold-match prof.*
final-gold-match cmd_push
final-gold-match cmd_data
final-gold-match literal_push
final-gold-match literal_data
final-gold-match u_controller.stage_count
final-gold-match u_controller.stage_cell_index
final-gold-match u_controller.stage_block_slot
final-gold-match u_controller.stage_block_base
final-gold-match u_controller.stage_index
final-gold-match u_controller.stage_fail_block
final-gold-match u_controller.stage_raw_block
final-gold-match u_controller.stage_short
final-gold-match u_former.literal_bits
gold-nomatch *

[partition *]
merge *

[strategy pdr]
use sby
engine abc pdr
