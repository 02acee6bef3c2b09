dv/unit/sequencer/lint.vlt
rtl/lnl_pkg.sv
rtl/lnl_session_if.sv
rtl/lnl_slice_if.sv
rtl/lnl_record_if.sv
rtl/lnl_expect_if.sv
rtl/lnl_capture_if.sv
rtl/lnl_unload_if.sv
rtl/lnl_tp_if.sv
rtl/lnl_clock_gate.sv
rtl/lnl_capture_clock.sv
rtl/lnl_scan_sequencer.sv
dv/unit/sequencer/seq_lint_top.sv
