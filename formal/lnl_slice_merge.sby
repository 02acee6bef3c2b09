# Unbounded proof (k-induction, depth 4) at full width of the block merge, the
# last-slice register and the slot contents of lnl_slice_assembler, in the
# LBIST and stream phases, with free commands, seeds and hold rate. The cover
# task shows held bits in both phases, the reseed and a take within depth 10.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang lnl_pkg.sv lnl_session_if.sv lnl_cmd_if.sv lnl_slice_if.sv lnl_prpg.sv lnl_slice_assembler.sv lnl_slice_merge_formal.sv --top lnl_slice_merge_formal
prep -top lnl_slice_merge_formal
flatten
setundef -anyseq

[files]
rtl/lnl_pkg.sv
rtl/lnl_session_if.sv
rtl/lnl_cmd_if.sv
rtl/lnl_slice_if.sv
rtl/lnl_prpg.sv
rtl/lnl_slice_assembler.sv
formal/lnl_slice_merge_formal.sv
