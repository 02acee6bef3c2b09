# Unbounded proofs at full width. control (pdr): the port is 0 with no
# session, from the cycle after a halt, while stop is high, after the last
# flush pulse and after a reset, it changes only after an accepted first load
# or to 0, and a stream pattern takes its header entry. entries (k-induction,
# depth 6): with the table locked and LBIST patterns numbered from the start,
# an LBIST pattern takes the entry of the phase rule.
[tasks]
control
entries

[options]
mode prove
entries: depth 6

[engines]
control: abc pdr
entries: smtbmc bitwuzla

[script]
control: read_slang lnl_pkg.sv lnl_session_if.sv lnl_tp_if.sv lnl_test_points.sv lnl_test_points_chk.sv lnl_test_points_formal.sv --top lnl_test_points_formal
entries: read_slang lnl_pkg.sv lnl_session_if.sv lnl_tp_if.sv lnl_test_points.sv lnl_test_points_chk.sv lnl_test_points_formal.sv --top lnl_test_points_formal -G ENTRY_RULES=1
prep -top lnl_test_points_formal
delete c:*u_chk.a_* c:*u_chk.c_*
control: delete c:a_lbist_vector
entries: delete c:a_idle_off c:a_change c:a_halt_off c:a_stop_off c:a_flush_off c:a_reset_off c:a_port

[files]
rtl/lnl_pkg.sv
rtl/lnl_session_if.sv
rtl/lnl_tp_if.sv
rtl/lnl_test_points.sv
rtl/chk/lnl_test_points_chk.sv
formal/lnl_test_points_formal.sv
