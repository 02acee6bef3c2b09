# Netlist with the cells' Liberty functions inlined, for Verilator. The caller
# names the top, the netlist and the output in LNL_GATE_TOP, LNL_GATE_NETLIST
# and LNL_GATE_FLAT.
yosys -import

source syn/asap7_libs.tcl
foreach lib $cell_libs {
  read_liberty -ignore_miss_func $lib
}

# The macros' bus pins are read only as black boxes, which is all we need here
foreach lib $macro_libs {
  read_liberty -lib $lib
}

read_verilog $::env(LNL_GATE_NETLIST)

# read_liberty skips the clock-gate cells, whose function is a state table, so
# they stay instances like the macros (fakeregfile_64x64) and are simulated from
# their own models
hierarchy -top $::env(LNL_GATE_TOP)
flatten
opt_clean -purge
write_verilog -noattr $::env(LNL_GATE_FLAT)
