rtl/lnl_pkg.sv
rtl/lnl_resp_if.sv
rtl/lnl_session_if.sv
rtl/lnl_session_controller.sv
rtl/chk/lnl_session_controller_chk.sv
dv/unit/session/tb_session.sv
