# Unbounded proof (k-induction, depth 1) at the full 64 bits and 16 inputs:
# signature of lnl_misr against the package step with the compare mask
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang lnl_pkg.sv lnl_resp_if.sv lnl_misr.sv lnl_misr_formal.sv --top lnl_misr_formal
prep -top lnl_misr_formal
flatten
setundef -anyseq

[files]
rtl/lnl_pkg.sv
rtl/lnl_resp_if.sv
rtl/lnl_misr.sv
formal/lnl_misr_formal.sv
