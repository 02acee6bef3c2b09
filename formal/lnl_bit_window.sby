# Unbounded proof (k-induction, depth 1) at the full 128-bit window, for
# the tester's four 16-bit lanes and the in-field single 64-bit word
[tasks]
word16
word64

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
word16: read_slang -D FORMAL lnl_pkg.sv lnl_session_if.sv lnl_word_if.sv lnl_window_if.sv lnl_bit_window.sv lnl_bit_window_formal_chk.sv lnl_bit_window_formal.sv --top lnl_bit_window_formal -G WORD_W=16 -G WORD_LANES=4
word64: read_slang -D FORMAL lnl_pkg.sv lnl_session_if.sv lnl_word_if.sv lnl_window_if.sv lnl_bit_window.sv lnl_bit_window_formal_chk.sv lnl_bit_window_formal.sv --top lnl_bit_window_formal -G WORD_W=64 -G WORD_LANES=1
prep -top lnl_bit_window_formal
delete c:*u_formal_chk.a_*
flatten
techmap t:$shiftx
setundef -anyseq

[files]
rtl/lnl_pkg.sv
rtl/lnl_session_if.sv
rtl/lnl_word_if.sv
rtl/lnl_window_if.sv
rtl/lnl_bit_window.sv
rtl/chk/lnl_bit_window_formal_chk.sv
formal/lnl_bit_window_formal.sv
