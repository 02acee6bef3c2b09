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
gold-nomatch u_reader.status
gold-nomatch words.*
gold-nomatch session.*
gold-nomatch u_reader.rdata
gold-nomatch u_reader.rid
gold-nomatch u_reader.arcache
gold-nomatch u_reader.session_error
gold-nomatch u_reader.prefetch_in
gold-nomatch u_reader.u_prefetch.push_data
gold-nomatch u_reader.u_tracker.push_data

# Copies of ports are left unmatched, and each wide register or storage port
# is proved as one partition, because its bit slices would each carry the
# whole mux in front of it
[partition lnl_axi_reader_legal]
merge status status
merge u_reader.u_prefetch.u_storage.write_data u_reader.u_prefetch.u_storage.write_data
merge u_reader.u_prefetch.u_storage.read_data u_reader.u_prefetch.u_storage.read_data
merge u_reader.u_prefetch.head u_reader.u_prefetch.head
merge word_data word_data
merge u_reader.base_word u_reader.base_word
merge araddr araddr
merge u_reader.repay u_reader.repay
merge u_reader.forgotten_sum u_reader.forgotten_sum
merge u_reader.forgotten_next u_reader.forgotten_next
merge u_reader.forgotten_kept u_reader.forgotten_kept
merge u_reader.forgotten u_reader.forgotten
merge u_reader.charge u_reader.charge
merge u_reader.page_index u_reader.page_index
merge arlen arlen
merge u_reader.u_tracker.u_storage.write_data u_reader.u_tracker.u_storage.write_data
merge u_reader.u_tracker.u_storage.read_data u_reader.u_tracker.u_storage.read_data
merge u_reader.u_tracker.head u_reader.u_tracker.head
merge u_reader.prefetch_count u_reader.prefetch_count
merge u_reader.u_prefetch.u_storage.write_addr u_reader.u_prefetch.u_storage.write_addr
merge u_reader.u_prefetch.u_storage.read_addr u_reader.u_prefetch.u_storage.read_addr
merge u_reader.prefetch_write_ptr u_reader.prefetch_write_ptr
merge u_reader.tracker_count u_reader.tracker_count
merge error_code error_code
merge arid arid
merge arcache arcache
merge u_reader.u_tracker.u_storage.write_addr u_reader.u_tracker.u_storage.write_addr
merge u_reader.u_tracker.u_storage.read_addr u_reader.u_tracker.u_storage.read_addr
merge u_reader.u_tracker.u_next_storage.write_addr u_reader.u_tracker.u_next_storage.write_addr
merge u_reader.u_prefetch.u_next_storage.write_addr u_reader.u_prefetch.u_next_storage.write_addr
merge u_reader.u_prefetch.u_next_storage.read_addr u_reader.u_prefetch.u_next_storage.read_addr
merge word_avail word_avail
merge u_reader.u_prefetch.u_next_storage.write_data u_reader.u_prefetch.u_next_storage.write_data
merge u_reader.u_tracker.u_next_storage.write_data u_reader.u_tracker.u_next_storage.write_data
merge u_reader.u_tracker.u_next_storage.read_addr u_reader.u_tracker.u_next_storage.read_addr
merge u_reader.tracker_write_ptr u_reader.tracker_write_ptr
merge u_reader.arsize u_reader.arsize
merge u_reader.arprot u_reader.arprot

[strategy sat]
use sat
depth 1
