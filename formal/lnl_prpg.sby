# Unbounded proof (k-induction, depth 1) at the full 64 bits: state, cluster
# and cell mux of lnl_prpg against the package step and phase shifter rows
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang lnl_pkg.sv lnl_prpg.sv lnl_prpg_formal.sv --top lnl_prpg_formal
prep -top lnl_prpg_formal
flatten
setundef -anyseq

[files]
rtl/lnl_pkg.sv
rtl/lnl_prpg.sv
formal/lnl_prpg_formal.sv
