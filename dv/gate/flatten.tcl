# Netlist with the cells' Liberty functions inlined, for Verilator
yosys -import

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set out build/gate

foreach lib [list \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz] {
  read_liberty -ignore_miss_func $lib_dir/$lib
}
read_verilog dv/gate/icg_cell.v
read_verilog build/synth/lnl_top_tester.v
hierarchy -check -top lnl_top_tester
flatten
opt_clean -purge
write_verilog -noattr $out/lnl_top_tester_flat.v
