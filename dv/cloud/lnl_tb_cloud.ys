# Synthesize the partition's capture logic to two-input gates
read_verilog -sv lnl_tb_cloud.sv
hierarchy -check -top lnl_tb_cloud
synth -flatten -top lnl_tb_cloud
abc -g AND,NAND,OR,NOR,XOR,XNOR,ANDNOT,ORNOT
opt_clean -purge
write_verilog -noattr cloud_netlist.v
write_json cloud_netlist.json
tee -o cloud_stat.txt stat
