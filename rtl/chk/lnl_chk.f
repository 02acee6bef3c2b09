rtl/chk/lnl_xmask_compactor_chk.sv
