rtl/lnl_pkg.sv
rtl/lnl_reg_if.sv
rtl/lnl_profile_cfg_if.sv
rtl/lnl_sync_bit.sv
rtl/lnl_reset_sync.sv
rtl/lnl_tap_bridge.sv
rtl/lnl_jtag_tap.sv
rtl/lnl_regfile_pkg.sv
rtl/lnl_regfile_config.sv
rtl/lnl_regfile.sv
rtl/chk/lnl_jtag_tap_chk.sv
rtl/chk/lnl_tap_bridge_chk.sv
rtl/chk/lnl_regfile_chk.sv
dv/unit/tap/tb_tap.sv
