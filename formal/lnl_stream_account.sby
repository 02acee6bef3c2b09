# Bit account of lnl_huffman_decoder from its outputs alone, one step
# (complete, because the decoder holds no state): the bits consumed are the
# taken codewords, each followed by its raw block, in slot order from view
# bit 0, or the raw field, and each taken slot holds the canonical codeword
# of its index. Same tasks and limits as lnl_huffman_decoder.sby.
[tasks]
rows4
cell_length6
length6
raw6
block6_1
block6_2
fail_cluster6_1

[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
rows4: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=4
cell_length6: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=6 -G SHAPE=1
length6: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=6 -G SHAPE=3
raw6: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=6 -G SHAPE=5
block6_1: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=6 -G SHAPE=4 -G LEFT_MIN=1 -G LEFT_MAX=1
block6_2: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=6 -G SHAPE=4 -G LEFT_MIN=2 -G LEFT_MAX=2
fail_cluster6_1: read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_huffman_decoder_formal_chk.sv lnl_decode_tables_formal.sv lnl_huffman_decoder_formal.sv --top lnl_huffman_decoder_formal -G MAX_LENGTH=6 -G SHAPE=2 -G LEFT_MIN=1 -G LEFT_MAX=1
prep -top lnl_huffman_decoder_formal
delete c:*u_formal_chk.a_* c:*a_account* %d
select -assert-count 25 c:*a_account*
flatten
setundef -anyseq

[files]
rtl/lnl_pkg.sv
rtl/lnl_window_if.sv
rtl/lnl_dec_if.sv
rtl/lnl_profile_if.sv
rtl/lnl_huffman_decoder.sv
rtl/chk/lnl_huffman_decoder_formal_chk.sv
formal/lnl_decode_tables_formal.sv
formal/lnl_huffman_decoder_formal.sv
