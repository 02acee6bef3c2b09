# The decoder holds no state, so a check of one step is a complete proof.
# Reduced code: codeword lengths 1 to 4 (up to 16 symbols) with the decoder
# built for 4-bit codes, the full 64-bit view and all five slots.
[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=4
prep -top lnl_huffman_decoder_formal
flatten
setundef -anyseq

[files]
rtl/lnl_pkg.sv
rtl/lnl_window_if.sv
rtl/lnl_dec_if.sv
rtl/lnl_profile_if.sv
rtl/lnl_huffman_decoder.sv
rtl/chk/lnl_huffman_decoder_formal_chk.sv
formal/lnl_huffman_decoder_formal.sv
