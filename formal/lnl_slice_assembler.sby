# Unbounded proof (k-induction, depth 4) at full width, stream phase only (no LBIST patterns), with
# free commands in place of the decode controller, seen through the FIFO's count, head and next entry
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang lnl_pkg.sv lnl_session_if.sv lnl_cmd_if.sv lnl_slice_if.sv lnl_prpg.sv lnl_slice_assembler.sv lnl_slice_assembler_formal.sv --top lnl_slice_assembler_formal
prep -top lnl_slice_assembler_formal
flatten
setundef -anyseq

[files]
rtl/lnl_pkg.sv
rtl/lnl_session_if.sv
rtl/lnl_cmd_if.sv
rtl/lnl_slice_if.sv
rtl/lnl_prpg.sv
rtl/lnl_slice_assembler.sv
formal/lnl_slice_assembler_formal.sv
