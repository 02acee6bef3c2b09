# m02, first half: the tester build's session controller never broadcasts
# armed and running together. Both are decoded from the state register, armed
# from ARMED and START and running from RUNNING and STOPPING, so the property
# holds in every value of that register. k-induction from any state, which
# needs no reset, proves it at full size on the unchanged RTL, and m02.eqy
# takes it as given.

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define lnl_pkg.sv lnl_resp_if.sv lnl_session_if.sv lnl_session_controller.sv lnl_session_armed_running.sv --top lnl_session_armed_running --allow-toplevel-iface-ports
prep -top lnl_session_armed_running

[files]
gold/rtl/lnl_pkg.sv
gold/rtl/lnl_resp_if.sv
gold/rtl/lnl_session_if.sv
gold/rtl/lnl_session_controller.sv
eqy/lnl_session_armed_running.sv
