rtl/chk/lnl_apb_slave_chk.sv
rtl/chk/lnl_regfile_chk.sv
rtl/chk/lnl_xmask_compactor_chk.sv
rtl/chk/lnl_response_checker_chk.sv
rtl/chk/lnl_fail_log_chk.sv
rtl/chk/lnl_session_controller_chk.sv
rtl/chk/lnl_axi_reader_chk.sv
rtl/chk/lnl_bit_window_chk.sv
rtl/chk/lnl_huffman_decoder_chk.sv
rtl/chk/lnl_huffman_decoder_bind.sv
rtl/chk/lnl_profile_tables_chk.sv
rtl/chk/lnl_prpg_chk.sv
rtl/chk/lnl_misr_chk.sv
rtl/chk/lnl_slice_assembler_chk.sv
rtl/chk/lnl_decode_controller_chk.sv
rtl/chk/lnl_decode_loop_chk.sv
rtl/chk/lnl_decode_loop_bind_infield.sv
rtl/chk/lnl_decode_queues_chk.sv
rtl/chk/lnl_rf_fifo_chk.sv
rtl/chk/lnl_capture_clock_chk.sv
rtl/chk/lnl_scan_sequencer_chk.sv
rtl/chk/lnl_test_points_chk.sv
rtl/chk/lnl_fifo_formal_chk.sv
rtl/chk/lnl_bit_window_formal_chk.sv
rtl/chk/lnl_huffman_decoder_formal_chk.sv
rtl/chk/lnl_slice_assembler_formal_chk.sv
rtl/chk/lnl_capture_clock_formal_chk.sv
rtl/chk/lnl_clock_gate_formal_chk.sv
rtl/chk/lnl_decode_queues_formal_chk.sv
