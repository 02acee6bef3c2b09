# Unbounded proof (k-induction, depth 3) at the full 128-bit window, for
# the tester's 16-bit words and the in-field 64-bit words
[tasks]
word16
word64

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
word16: read_slang lnl_pkg.sv lnl_session_if.sv lnl_word_if.sv lnl_window_if.sv lnl_bit_window.sv lnl_bit_window_formal.sv --top lnl_bit_window_formal -G WORD_W=16
word64: read_slang lnl_pkg.sv lnl_session_if.sv lnl_word_if.sv lnl_window_if.sv lnl_bit_window.sv lnl_bit_window_formal.sv --top lnl_bit_window_formal -G WORD_W=64
prep -top lnl_bit_window_formal
flatten
techmap t:$shiftx
setundef -anyseq

[files]
rtl/lnl_pkg.sv
rtl/lnl_session_if.sv
rtl/lnl_word_if.sv
rtl/lnl_window_if.sv
rtl/lnl_bit_window.sv
formal/lnl_bit_window_formal.sv
