# m83, first half: the decode controller and the command former read the log2
# length only for a row that completes a group. Two copies run side by side
# from a common state, with a free log2 length for copy b on every other row,
# and their registers and outputs stay equal, the stage count aside where no
# one reads it. The equalities are the induction's invariant, so one step
# proves them for every input sequence. It runs on the unchanged RTL at full
# size, and m83.eqy takes it as given.

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define lnl_pkg.sv lnl_dec_if.sv lnl_profile_if.sv lnl_session_if.sv lnl_decode_controller.sv lnl_command_former.sv lnl_length_read_pair.sv --top lnl_length_read_pair
prep -top lnl_length_read_pair

[files]
gold/rtl/lnl_pkg.sv
gold/rtl/lnl_dec_if.sv
gold/rtl/lnl_profile_if.sv
gold/rtl/lnl_session_if.sv
gold/rtl/lnl_decode_controller.sv
gold/rtl/lnl_command_former.sv
eqy/lnl_length_read_pair.sv
