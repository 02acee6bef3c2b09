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
rtl/chk/lnl_capture_clock_chk.sv
rtl/chk/lnl_scan_sequencer_chk.sv
dv/unit/common/lnl_unit_pkg.sv
dv/unit/common/lnl_unit_clock.sv
dv/unit/common/lnl_unit_domain_monitor.sv
dv/unit/sequencer/seq_chain_model.sv
dv/unit/sequencer/tb_scan_sequencer.sv
