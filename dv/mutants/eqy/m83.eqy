# m83, second half: the zero that the log2 length reads without a Length
# codeword, flipped to all ones. m83.sby proves that the controller and the
# former read the log2 length only for a row that completes a group, so the
# wrapper shows it only for such rows, and eqy proves the decoder alone. The
# log2 length itself stays unmatched, because it differs on the other rows.
# Only the wrapper's ports are matched, the decoder is one partition, and
# ABC's PDR proves the ports equal. The decoder holds no state, so this
# covers every cycle.

[gold]
read_slang --no-synthesis-define gold/rtl/lnl_pkg.sv gold/rtl/lnl_window_if.sv gold/rtl/lnl_dec_if.sv gold/rtl/lnl_profile_if.sv gold/rtl/lnl_huffman_decoder.sv eqy/lnl_decoder_length_read.sv --top lnl_decoder_length_read
prep -top lnl_decoder_length_read

[gate]
read_slang --no-synthesis-define gate/rtl/lnl_pkg.sv gate/rtl/lnl_window_if.sv gate/rtl/lnl_dec_if.sv gate/rtl/lnl_profile_if.sv gate/rtl/lnl_huffman_decoder.sv eqy/lnl_decoder_length_read.sv --top lnl_decoder_length_read
prep -top lnl_decoder_length_read

[match *]
gold-nomatch dec.*
gold-nomatch window.*
gold-nomatch profile.*
gold-nomatch group_row
gold-nomatch u_decoder.*

[partition *]
merge *

[strategy pdr]
use sby
engine abc pdr
xprop off
