rtl/lnl_pkg.sv
rtl/lnl_reg_if.sv
rtl/lnl_profile_cfg_if.sv
rtl/lnl_regfile_pkg.sv
rtl/lnl_regfile_config.sv
rtl/lnl_regfile.sv
rtl/lnl_storage.sv
rtl/lnl_fifo.sv
rtl/lnl_fail_log.sv
rtl/chk/lnl_regfile_chk.sv
rtl/chk/lnl_fail_log_chk.sv
dv/unit/regfile/tb_regfile.sv
