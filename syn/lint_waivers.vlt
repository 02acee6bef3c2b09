`verilator_config

// The package also carries constants that only testbenches and the in-field
// build read
lint_off -rule UNUSEDPARAM -file "*rtl/lnl_pkg.sv"

// The active profile view carries the whole bank, and each reader takes only
// the fields it needs
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnl_profile_if.sv" -match "*'active'*"

// lbist_active is broadcast for units that switch at the LBIST hand-over; no
// unit of the tester build reads it
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnl_session_if.sv" -match "*'lbist_active'*"

// The loop block's room counts and the queues' counts are compared only by the
// bound core checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnl_core.sv" -match "*'loop_*_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnl_core.sv" -match "*'queue_*_count'*"

// Header decode reads the fields it checks here; the rest go into the record
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnl_decode_controller.sv" -match "*'header'*"

// Queue flags and pointers that only the bound checkers observe
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnl_decode_queues.sv" -match "*'rec_full'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnl_decode_queues.sv" -match "*'expect_full'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnl_decode_queues.sv" -match "*'expect_write_ptr'*"

// The AXI reader and the failure log have no use for the entry behind their
// FIFOs' heads
lint_off -rule PINCONNECTEMPTY -file "*rtl/lnl_axi_reader.sv" -match "*'next'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/lnl_fail_log.sv" -match "*'next'*"

// The launch forecast reads only the kind and count of the entry behind the
// command FIFO's head
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnl_cmd_if.sv" -match "*'next_cmd'*"

// The LFSR state output of the PRPG is observed only by its checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnl_slice_assembler.sv" -match "*'prpg_state'*"

// Register layouts carry reserved bits, which writes ignore
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnl_regfile.sv" -match "*'new_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnl_regfile_config.sv" -match "*'new_*'*"

// Taken and dropped ticks are probed by the testbench, not used in the build
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnl_top_tester.sv" -match "*'tick_*'*"

// Register addresses are whole words, so the byte offset of paddr is not
// decoded
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnl_apb_slave.sv" -match "*'paddr'*"

// The in-field build has no scan-out pins; compacted responses only feed the
// MISR and the response checker inside the core
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnl_top_infield.sv" -match "*'chan_out'*"

// The tester build has no stream reader, interrupt or safety-manager port, so
// these core outputs end at its top
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnl_top_tester.sv" -match "*'stream_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnl_top_tester.sv" -match "*'decoder_starved'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnl_top_tester.sv" -match "*'irq'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnl_top_tester.sv" -match "*'busy'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnl_top_tester.sv" -match "*'done'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnl_top_tester.sv" -match "*'pass'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnl_top_tester.sv" -match "*'fail'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnl_top_tester.sv" -match "*'error'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnl_top_tester.sv" -match "*'cycles'*"
