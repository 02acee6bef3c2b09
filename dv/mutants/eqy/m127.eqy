# m127: the tester core's decoder_starved tie, which lnl_top_tester never
# reads. The units stay as black boxes on both sides, because their files are
# the same in both, and only the top and lnl_core are flattened. Unread cells
# are removed, so the tie is gone, and eqy proves every box input and output
# port equal. The wires into the boxes are kept, because a box input tied to
# a constant would otherwise lose its name and escape the comparison.

[gold]
read_slang --no-synthesis-define --keep-hierarchy gold/rtl/lnl_pkg.sv gold/rtl/lnl_word_if.sv gold/rtl/lnl_window_if.sv gold/rtl/lnl_dec_if.sv gold/rtl/lnl_profile_if.sv gold/rtl/lnl_profile_cfg_if.sv gold/rtl/lnl_cmd_if.sv gold/rtl/lnl_record_if.sv gold/rtl/lnl_expect_if.sv gold/rtl/lnl_slice_if.sv gold/rtl/lnl_capture_if.sv gold/rtl/lnl_unload_if.sv gold/rtl/lnl_resp_if.sv gold/rtl/lnl_reg_if.sv gold/rtl/lnl_session_if.sv gold/rtl/lnl_tp_if.sv gold/rtl/lnl_storage.sv gold/rtl/lnl_fifo.sv gold/rtl/fakeregfile_64x64.sv gold/rtl/lnl_rf_storage.sv gold/rtl/lnl_rf_fifo.sv gold/rtl/lnl_sync_bit.sv gold/rtl/lnl_reset_sync.sv gold/rtl/lnl_clock_gate.sv gold/rtl/lnl_tester_ingress.sv gold/rtl/lnl_bit_window.sv gold/rtl/lnl_huffman_decoder.sv gold/rtl/lnl_profile_tables.sv gold/rtl/lnl_prpg.sv gold/rtl/lnl_misr.sv gold/rtl/lnl_slice_assembler.sv gold/rtl/lnl_decode_queues.sv gold/rtl/lnl_decode_controller.sv gold/rtl/lnl_decode_loop.sv gold/rtl/lnl_decode_loop_tester.sv gold/rtl/lnl_command_former.sv gold/rtl/lnl_scan_sequencer.sv gold/rtl/lnl_capture_clock.sv gold/rtl/lnl_test_points.sv gold/rtl/lnl_xmask_compactor.sv gold/rtl/lnl_response_checker.sv gold/rtl/lnl_fail_log.sv gold/rtl/lnl_session_controller.sv gold/rtl/lnl_regfile_pkg.sv gold/rtl/lnl_regfile_config.sv gold/rtl/lnl_regfile.sv gold/rtl/lnl_tap_bridge.sv gold/rtl/lnl_jtag_tap.sv gold/rtl/lnl_core.sv gold/rtl/lnl_top_tester.sv --top lnl_top_tester
hierarchy -top lnl_top_tester
blackbox A:top %n lnl_core$* %d
flatten
setattr -set keep 1 t:lnl_*$* %ci1 w:* %i
opt_clean -purge

[gate]
read_slang --no-synthesis-define --keep-hierarchy gate/rtl/lnl_pkg.sv gate/rtl/lnl_word_if.sv gate/rtl/lnl_window_if.sv gate/rtl/lnl_dec_if.sv gate/rtl/lnl_profile_if.sv gate/rtl/lnl_profile_cfg_if.sv gate/rtl/lnl_cmd_if.sv gate/rtl/lnl_record_if.sv gate/rtl/lnl_expect_if.sv gate/rtl/lnl_slice_if.sv gate/rtl/lnl_capture_if.sv gate/rtl/lnl_unload_if.sv gate/rtl/lnl_resp_if.sv gate/rtl/lnl_reg_if.sv gate/rtl/lnl_session_if.sv gate/rtl/lnl_tp_if.sv gate/rtl/lnl_storage.sv gate/rtl/lnl_fifo.sv gate/rtl/fakeregfile_64x64.sv gate/rtl/lnl_rf_storage.sv gate/rtl/lnl_rf_fifo.sv gate/rtl/lnl_sync_bit.sv gate/rtl/lnl_reset_sync.sv gate/rtl/lnl_clock_gate.sv gate/rtl/lnl_tester_ingress.sv gate/rtl/lnl_bit_window.sv gate/rtl/lnl_huffman_decoder.sv gate/rtl/lnl_profile_tables.sv gate/rtl/lnl_prpg.sv gate/rtl/lnl_misr.sv gate/rtl/lnl_slice_assembler.sv gate/rtl/lnl_decode_queues.sv gate/rtl/lnl_decode_controller.sv gate/rtl/lnl_decode_loop.sv gate/rtl/lnl_decode_loop_tester.sv gate/rtl/lnl_command_former.sv gate/rtl/lnl_scan_sequencer.sv gate/rtl/lnl_capture_clock.sv gate/rtl/lnl_test_points.sv gate/rtl/lnl_xmask_compactor.sv gate/rtl/lnl_response_checker.sv gate/rtl/lnl_fail_log.sv gate/rtl/lnl_session_controller.sv gate/rtl/lnl_regfile_pkg.sv gate/rtl/lnl_regfile_config.sv gate/rtl/lnl_regfile.sv gate/rtl/lnl_tap_bridge.sv gate/rtl/lnl_jtag_tap.sv gate/rtl/lnl_core.sv gate/rtl/lnl_top_tester.sv --top lnl_top_tester
hierarchy -top lnl_top_tester
blackbox A:top %n lnl_core$* %d
flatten
setattr -set keep 1 t:lnl_*$* %ci1 w:* %i
opt_clean -purge

# Each wide bus, box inputs included, is proved as one partition, because
# its bit slices would each carry the whole cone in front of it
[partition lnl_top_tester]
merge u_core.scan_out u_core.scan_out
merge u_core.reader_status u_core.reader_status
merge u_core.broadcast.lbist_geometry u_core.broadcast.lbist_geometry
merge u_core.broadcast.lbist_patterns u_core.broadcast.lbist_patterns
merge u_core.stream_error_code u_core.stream_error_code
merge u_core.broadcast.phase u_core.broadcast.phase
merge u_core.status u_core.status

[strategy sat]
use sat
depth 1
