# Bounded proof, depth 6, of the decode chain harness with the entry
# account of lnl_decode_account_formal_chk instantiated in it:
# every group, literal, pattern, record and expect entry the controller pushes
# against the codewords and raw fields it took. Same limits as
# lnl_decode_chain.sby (codewords of 1 to 4 bits, patterns of at most two
# slices). The chain's own assertions are left to lnl_decode_chain.sby.
# Steps 0 to 5 take seconds, and step 6 alone runs past five minutes with the
# queues on the register-file macro model, so the depth stays below the chain
# proof's.
[tasks]
prove

[options]
prove: mode bmc
prove: depth 6

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define -D LNL_DECODE_ACCOUNT lnl_pkg.sv lnl_session_if.sv lnl_window_if.sv lnl_dec_if.sv lnl_profile_if.sv lnl_cmd_if.sv lnl_record_if.sv lnl_expect_if.sv lnl_slice_if.sv lnl_storage.sv lnl_fifo.sv fakeregfile_64x64.sv lnl_rf_storage.sv lnl_rf_fifo.sv lnl_huffman_decoder.sv lnl_decode_queues.sv lnl_decode_controller.sv lnl_command_former.sv lnl_prpg.sv lnl_slice_assembler.sv lnl_decode_chain_formal.sv lnl_decode_account_formal_chk.sv --top lnl_decode_chain_formal
prep -top lnl_decode_chain_formal
select -assert-count 13 c:*a_account_*
delete c:a_cell_length c:a_fail_literal c:a_blocks_closed c:a_blocks_open c:a_cluster_width c:a_commands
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
formal/lnl_decode_chain_formal.sv
rtl/chk/lnl_decode_account_formal_chk.sv
