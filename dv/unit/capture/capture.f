rtl/lnl_pkg.sv
rtl/lnl_capture_if.sv
rtl/lnl_clock_gate.sv
rtl/lnl_capture_clock.sv
rtl/chk/lnl_capture_clock_chk.sv
rtl/chk/lnl_capture_clock_formal_chk.sv
dv/unit/common/lnl_unit_pkg.sv
dv/unit/common/lnl_unit_clock.sv
dv/unit/common/lnl_unit_domain_monitor.sv
dv/unit/capture/tb_capture_clock.sv
