rtl/lnl_reset_sync.sv
dv/cloud/lnl_tb_cloud_pkg.sv
dv/top/lnl_tb_pkg.sv
dv/top/lnl_tb_if.sv
dv/top/lnl_tb_jtag_pkg.sv
dv/top/lnl_tb_test_pkg.sv
dv/top/lnl_tb_partition.sv
dv/top/lnl_tb_tester.sv
dv/top/lnl_tb_monitor.sv
dv/top/lnl_tb_bench.sv
dv/top/lnl_tb_top.sv
