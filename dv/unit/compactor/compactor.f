rtl/lnl_pkg.sv
rtl/lnl_unload_if.sv
rtl/lnl_resp_if.sv
rtl/lnl_xmask_compactor.sv
rtl/chk/lnl_xmask_compactor_chk.sv
dv/unit/common/lnl_unit_pkg.sv
dv/unit/common/lnl_unit_clock.sv
dv/unit/compactor/tb_compactor.sv
