# m120: the start cycle's reservation. The wrapper gives the reader only the
# burst lengths that the register file accepts (1 to 16), because a length of
# zero is refused there and is the only input that tells the two apart. The
# settings and the burst size stay unmatched, so that the limit reaches the
# issue decision.

[gold]
read_slang --no-synthesis-define gold/rtl/lnl_pkg.sv gold/rtl/lnl_word_if.sv gold/rtl/lnl_session_if.sv gold/rtl/lnl_storage.sv gold/rtl/lnl_fifo.sv gold/rtl/lnl_axi_reader.sv eqy/lnl_axi_reader_legal.sv --top lnl_axi_reader_legal
prep -top lnl_axi_reader_legal

[gate]
read_slang --no-synthesis-define gate/rtl/lnl_pkg.sv gate/rtl/lnl_word_if.sv gate/rtl/lnl_session_if.sv gate/rtl/lnl_storage.sv gate/rtl/lnl_fifo.sv gate/rtl/lnl_axi_reader.sv eqy/lnl_axi_reader_legal.sv --top lnl_axi_reader_legal
prep -top lnl_axi_reader_legal

[match *]
gold-nomatch cfg
gold-nomatch u_reader.cfg
gold-nomatch u_reader.page_beats
gold-nomatch u_reader.left_beats
gold-nomatch u_reader.limit_beats
gold-nomatch u_reader.beats
gold-nomatch u_reader.reserved
gold-nomatch u_reader.reserve_after

[strategy sat]
use sat
depth 1
