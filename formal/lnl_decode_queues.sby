# The command FIFO with its literals and the record queue with its geometry
# lane: an unbounded proof at 4 commands, where the FIFO fills and its
# pointers wrap, and a bounded one, depth 12, at the full 64 commands.
# The bounded task runs on abc bmc3, which takes the register-file macros
# bit by bit and finishes in under a minute where smtbmc with yices took
# about four. A failure there ends as ERROR without a trace, because the
# witness of the bit-blasted macros does not convert back, so a trace is
# taken by running the task once more on smtbmc yices.
[tasks]
depth4
depth64

[options]
depth4: mode prove
depth64: mode bmc
depth64: depth 12

[engines]
depth4: abc pdr
depth64: abc bmc3

[script]
depth4: read_slang --no-synthesis-define -D FORMAL lnl_pkg.sv lnl_cmd_if.sv lnl_record_if.sv lnl_expect_if.sv lnl_storage.sv lnl_fifo.sv fakeregfile_64x64.sv lnl_rf_storage.sv lnl_rf_fifo.sv lnl_decode_queues.sv lnl_decode_queues_formal_chk.sv lnl_decode_queues_formal.sv --top lnl_decode_queues_formal -G CMD_DEPTH=4
depth64: read_slang --no-synthesis-define -D FORMAL lnl_pkg.sv lnl_cmd_if.sv lnl_record_if.sv lnl_expect_if.sv lnl_storage.sv lnl_fifo.sv fakeregfile_64x64.sv lnl_rf_storage.sv lnl_rf_fifo.sv lnl_decode_queues.sv lnl_decode_queues_formal_chk.sv lnl_decode_queues_formal.sv --top lnl_decode_queues_formal
prep -top lnl_decode_queues_formal
delete c:*u_formal_chk.a_*
flatten
setundef -anyseq

[files]
rtl/lnl_pkg.sv
rtl/lnl_cmd_if.sv
rtl/lnl_record_if.sv
rtl/lnl_expect_if.sv
rtl/lnl_storage.sv
rtl/lnl_fifo.sv
rtl/fakeregfile_64x64.sv
rtl/lnl_rf_storage.sv
rtl/lnl_rf_fifo.sv
rtl/lnl_decode_queues.sv
rtl/chk/lnl_decode_queues_formal_chk.sv
formal/lnl_decode_queues_formal.sv
