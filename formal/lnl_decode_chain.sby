# Bounded proof, depth 10, of codeword and command conservation from the
# decoder to the slice assembler, with free hold entries and a free hold
# block. Codewords are 1 to 4 bits long and patterns at most two slices long,
# and the datapath keeps its full widths, since the units have no size
# parameters. The prove task also follows one command's block mask from its
# push to the assembler's merge. The placed task proves, to the same depth,
# every placed cluster against the merge of the generated bits with a model
# of the last-slice register, which costs too much to share a task with the
# rest. The cover task shows that groups, failed clusters over one and two
# rows, a second pattern, command pops, a hold group, a hold block and held
# bits that are not zero all fall inside the depth.
[tasks]
prove
placed
cover

[options]
prove: mode bmc
prove: depth 10
placed: mode bmc
placed: depth 10
cover: mode cover
cover: depth 10

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define lnl_pkg.sv lnl_session_if.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_cmd_if.sv lnl_record_if.sv lnl_expect_if.sv lnl_slice_if.sv lnl_storage.sv lnl_fifo.sv fakeregfile_64x64.sv lnl_rf_storage.sv lnl_rf_fifo.sv lnl_huffman_decoder.sv lnl_decode_queues.sv lnl_decode_controller.sv lnl_command_former.sv lnl_decode_tables_formal.sv lnl_decode_front_formal.sv lnl_prpg.sv lnl_slice_assembler.sv lnl_decode_chain_formal.sv --top lnl_decode_chain_formal
prep -top lnl_decode_chain_formal
prove: chformal -assert -remove c:*a_placed* c:*a_last_slice* c:*a_slice_position*
placed: select -assert-count 3 c:*a_placed* c:*a_last_slice* c:*a_slice_position*
placed: chformal -assert -remove c:* c:*a_placed* c:*a_last_slice* %u c:*a_slice_position* %u %d
flatten
setundef -anyseq

[files]
rtl/lnl_pkg.sv
rtl/lnl_session_if.sv
rtl/lnl_window_if.sv
rtl/lnl_dec_if.sv
rtl/lnl_profile_if.sv
rtl/lnl_cmd_if.sv
rtl/lnl_record_if.sv
rtl/lnl_expect_if.sv
rtl/lnl_slice_if.sv
rtl/lnl_storage.sv
rtl/lnl_fifo.sv
rtl/fakeregfile_64x64.sv
rtl/lnl_rf_storage.sv
rtl/lnl_rf_fifo.sv
rtl/lnl_huffman_decoder.sv
rtl/lnl_decode_queues.sv
rtl/lnl_decode_controller.sv
rtl/lnl_command_former.sv
rtl/lnl_prpg.sv
rtl/lnl_slice_assembler.sv
formal/lnl_decode_tables_formal.sv
formal/lnl_decode_front_formal.sv
formal/lnl_decode_chain_formal.sv
