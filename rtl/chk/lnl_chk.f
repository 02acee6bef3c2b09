rtl/chk/lnl_xmask_compactor_chk.sv
rtl/chk/lnl_regfile_chk.sv
