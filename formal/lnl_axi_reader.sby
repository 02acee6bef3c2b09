# Unbounded proof (k-induction, depth 4) at full size against any slave and
# session sequence, with one configuration per trace
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang lnl_pkg.sv lnl_session_if.sv lnl_word_if.sv lnl_storage.sv lnl_fifo.sv lnl_axi_reader.sv lnl_axi_reader_formal.sv --top lnl_axi_reader_formal
prep -top lnl_axi_reader_formal
flatten
setundef -anyseq

[files]
rtl/lnl_pkg.sv
rtl/lnl_session_if.sv
rtl/lnl_word_if.sv
rtl/lnl_storage.sv
rtl/lnl_fifo.sv
rtl/lnl_axi_reader.sv
formal/lnl_axi_reader_formal.sv
