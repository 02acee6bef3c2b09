rtl/lnl_pkg.sv
rtl/lnl_word_if.sv
rtl/lnl_window_if.sv
rtl/lnl_dec_if.sv
rtl/lnl_profile_if.sv
rtl/lnl_profile_cfg_if.sv
rtl/lnl_cmd_if.sv
rtl/lnl_record_if.sv
rtl/lnl_expect_if.sv
rtl/lnl_slice_if.sv
rtl/lnl_capture_if.sv
rtl/lnl_unload_if.sv
rtl/lnl_resp_if.sv
rtl/lnl_reg_if.sv
rtl/lnl_session_if.sv
rtl/lnl_tp_if.sv
rtl/lnl_storage.sv
rtl/lnl_fifo.sv
rtl/fakeregfile_64x64.sv
rtl/lnl_rf_storage.sv
rtl/lnl_rf_fifo.sv
rtl/lnl_reset_sync.sv
rtl/lnl_clock_gate.sv
rtl/lnl_axi_reader.sv
rtl/lnl_bit_window.sv
rtl/lnl_huffman_decoder.sv
rtl/lnl_profile_tables.sv
rtl/lnl_prpg.sv
rtl/lnl_misr.sv
rtl/lnl_slice_assembler.sv
rtl/lnl_decode_queues.sv
rtl/lnl_decode_controller.sv
rtl/lnl_decode_loop.sv
rtl/lnl_decode_loop_infield.sv
rtl/lnl_command_former.sv
rtl/lnl_scan_sequencer.sv
rtl/lnl_capture_clock.sv
rtl/lnl_test_points.sv
rtl/lnl_xmask_compactor.sv
rtl/lnl_response_checker.sv
rtl/lnl_fail_log.sv
rtl/lnl_session_controller.sv
rtl/lnl_regfile_pkg.sv
rtl/lnl_regfile_config.sv
rtl/lnl_regfile.sv
rtl/lnl_apb_slave.sv
rtl/lnl_core.sv
rtl/lnl_top_infield.sv
