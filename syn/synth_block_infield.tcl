# Pointer loop block of the in-field build
set top lnl_decode_loop_infield
set out build/synth_block_infield
source syn/synth_block.tcl
