rtl/lnl_reset_sync.sv
dv/cloud/lnl_tb_cloud_pkg.sv
dv/top/lnl_tb_pkg.sv
dv/top_infield/lnl_tb_infield_if.sv
dv/top_infield/lnl_tb_infield_pkg.sv
dv/top_infield/lnl_tb_apb_pkg.sv
dv/top_infield/lnl_tb_infield_test_pkg.sv
dv/top/lnl_tb_partition.sv
dv/top_infield/lnl_tb_axi_memory.sv
dv/top_infield/lnl_tb_safety_manager.sv
dv/top/lnl_tb_monitor.sv
dv/top/lnl_tb_bench.sv
dv/top_infield/lnl_tb_infield_top.sv
