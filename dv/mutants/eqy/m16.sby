# m16, first half: at the slice assembler's command port a pattern or literal
# command at the head carries a zero count, and the head holds until it is
# popped or the queues clear. The command former and the decode queues run at
# full size on the unchanged RTL, with any stage, profile and pops, and
# m16.eqy takes both rules as given. The wrapper's invariants on the command
# FIFO's flops and macro words make the rules inductive, so k-induction closes
# in one step at the full depth of 64 entries.

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define lnl_pkg.sv lnl_profile_if.sv lnl_cmd_if.sv lnl_record_if.sv lnl_expect_if.sv lnl_storage.sv lnl_fifo.sv fakeregfile_64x64.sv lnl_rf_storage.sv lnl_rf_fifo.sv lnl_decode_queues.sv lnl_command_former.sv lnl_command_head_rules.sv --top lnl_command_head_rules --allow-toplevel-iface-ports
prep -top lnl_command_head_rules

[files]
gold/rtl/lnl_pkg.sv
gold/rtl/lnl_profile_if.sv
gold/rtl/lnl_cmd_if.sv
gold/rtl/lnl_record_if.sv
gold/rtl/lnl_expect_if.sv
gold/rtl/lnl_storage.sv
gold/rtl/lnl_fifo.sv
gold/rtl/fakeregfile_64x64.sv
gold/rtl/lnl_rf_storage.sv
gold/rtl/lnl_rf_fifo.sv
gold/rtl/lnl_decode_queues.sv
gold/rtl/lnl_command_former.sv
eqy/lnl_command_head_rules.sv
