# Elaboration checks of the tester build. read_slang ties a net that nothing
# drives to x, so the Makefile runs slang's undriven analysis before this script.
# SYNTHESIS stays undefined, so the register-file model and the clock gate's
# latch and AND model are checked rather than the library cells.
read_slang --no-synthesis-define -f rtl/lnl_tester.f --top lnl_top_tester
hierarchy -check -top lnl_top_tester
proc
flatten
opt_clean

# Latches only in the clock gate's simulation model
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_* t:$_DLATCH?_* t:$_DLATCHSR_* %u %u %u %u %u a:src=*lnl_clock_gate.sv* %d

# Combinational loops, multiply driven and undriven nets
check -assert

tee -q -o build/elab/stat.txt stat
