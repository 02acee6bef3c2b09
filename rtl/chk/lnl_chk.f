rtl/chk/lnl_xmask_compactor_chk.sv
rtl/chk/lnl_regfile_chk.sv
rtl/chk/lnl_prpg_chk.sv
rtl/chk/lnl_misr_chk.sv
rtl/chk/lnl_profile_tables_chk.sv
rtl/chk/lnl_decode_controller_chk.sv
rtl/chk/lnl_decode_queues_chk.sv
