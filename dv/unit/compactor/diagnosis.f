rtl/lnl_pkg.sv
rtl/lnl_unload_if.sv
rtl/lnl_resp_if.sv
rtl/lnl_session_if.sv
rtl/lnl_storage.sv
rtl/lnl_fifo.sv
rtl/lnl_xmask_compactor.sv
rtl/lnl_misr.sv
rtl/lnl_response_checker.sv
rtl/lnl_fail_log.sv
rtl/chk/lnl_xmask_compactor_chk.sv
rtl/chk/lnl_misr_chk.sv
rtl/chk/lnl_response_checker_chk.sv
rtl/chk/lnl_fail_log_chk.sv
dv/unit/common/lnl_unit_pkg.sv
dv/unit/common/lnl_unit_clock.sv
dv/unit/compactor/tb_diagnosis.sv
