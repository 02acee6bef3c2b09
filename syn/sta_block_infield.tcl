# Cells, flops and setup slack of the in-field pointer loop block alone
set top lnl_decode_loop_infield
set out build/synth_block_infield
source syn/sta_block.tcl
