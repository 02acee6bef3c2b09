# The decoder holds no state, so one step is a complete proof. Reduced code:
# codeword lengths 1 to 6 (up to 32 symbols, 64-bit view), because the
# decoder has no size parameter and the full 16 lengths do not finish.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=6
prep -top lnl_huffman_decoder_formal
flatten
setundef -anyseq

[files]
rtl/lnl_pkg.sv
rtl/lnl_window_if.sv
rtl/lnl_dec_if.sv
rtl/lnl_profile_if.sv
rtl/lnl_huffman_decoder.sv
formal/lnl_huffman_decoder_formal.sv
