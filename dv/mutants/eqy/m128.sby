# m128, first half: the decoder reports an invalid row only for a step request
# that goes. The decoder holds no state, so one step is a complete proof. It
# runs on the unchanged RTL at full size, and m128.eqy takes it as given.

[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang lnl_pkg.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_huffman_decoder.sv lnl_decoder_invalid_step.sv --top lnl_decoder_invalid_step
prep -top lnl_decoder_invalid_step

[files]
gold/rtl/lnl_pkg.sv
gold/rtl/lnl_window_if.sv
gold/rtl/lnl_dec_if.sv
gold/rtl/lnl_profile_if.sv
gold/rtl/lnl_huffman_decoder.sv
eqy/lnl_decoder_invalid_step.sv
