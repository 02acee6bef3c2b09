# m102, first half: the controller forms a continue stage entry only after a
# group command has been pushed since reset, from the state after reset and
# for any decoder, profile, session and queue pops. It runs on the unchanged
# RTL at full size, and m102.eqy takes it as given.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --no-synthesis-define lnl_pkg.sv lnl_dec_if.sv lnl_profile_if.sv lnl_session_if.sv lnl_decode_controller.sv lnl_group_before_continue.sv --top lnl_group_before_continue --allow-toplevel-iface-ports
prep -top lnl_group_before_continue

[files]
gold/rtl/lnl_pkg.sv
gold/rtl/lnl_dec_if.sv
gold/rtl/lnl_profile_if.sv
gold/rtl/lnl_session_if.sv
gold/rtl/lnl_decode_controller.sv
eqy/lnl_group_before_continue.sv
