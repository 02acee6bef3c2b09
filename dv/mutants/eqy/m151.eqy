# m151: the decode loop's unread halt tie. The loop hands the session view to
# the bit window and the decode controller, which stay whole, so that unread
# inputs and the cells behind them are removed on both sides. Neither reads
# halt. The row decoder, which takes no session view, is a black box on both
# sides, because its file is the same in both, and eqy proves its inputs
# equal. The wires into the box are kept, because an input tied to a constant
# would otherwise lose its name and escape the comparison. The registers of
# the two sides are matched and SAT proves each cone between them equal.

[gold]
read_slang --no-synthesis-define --keep-hierarchy gold/rtl/lnl_pkg.sv gold/rtl/lnl_word_if.sv gold/rtl/lnl_window_if.sv gold/rtl/lnl_dec_if.sv gold/rtl/lnl_profile_if.sv gold/rtl/lnl_session_if.sv gold/rtl/lnl_bit_window.sv gold/rtl/lnl_huffman_decoder.sv gold/rtl/lnl_decode_controller.sv gold/rtl/lnl_decode_loop.sv --top lnl_decode_loop
hierarchy -top lnl_decode_loop
blackbox lnl_huffman_decoder$*
flatten
setattr -set keep 1 t:lnl_huffman_decoder$* %ci1 w:* %i
opt_clean -purge

[gate]
read_slang --no-synthesis-define --keep-hierarchy gate/rtl/lnl_pkg.sv gate/rtl/lnl_word_if.sv gate/rtl/lnl_window_if.sv gate/rtl/lnl_dec_if.sv gate/rtl/lnl_profile_if.sv gate/rtl/lnl_session_if.sv gate/rtl/lnl_bit_window.sv gate/rtl/lnl_huffman_decoder.sv gate/rtl/lnl_decode_controller.sv gate/rtl/lnl_decode_loop.sv --top lnl_decode_loop
hierarchy -top lnl_decode_loop
blackbox lnl_huffman_decoder$*
flatten
setattr -set keep 1 t:lnl_huffman_decoder$* %ci1 w:* %i
opt_clean -purge

# Each wide register is proved as one partition, because its bit slices
# would each carry the whole mux in front of it
[partition lnl_decode_loop]
merge prof.active prof.active
merge window.bits window.bits
merge prof.table_active prof.table_active
merge active active
merge u_bit_window.lane_keep u_bit_window.lane_keep
merge stage stage
merge expect_data expect_data
merge u_decode_controller.run_left u_decode_controller.run_left
merge u_decode_controller.run_pos u_decode_controller.run_pos
merge u_decode_controller.run_clusters u_decode_controller.run_clusters
merge u_decode_controller.run_placed u_decode_controller.run_placed
merge u_decode_controller.run_done u_decode_controller.run_done
merge u_decode_controller.run_overrun u_decode_controller.run_overrun
merge u_decode_controller.header_current u_decode_controller.header_current

[strategy sat]
use sat
depth 1
