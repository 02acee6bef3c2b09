# Bounded proof, depth 12, of the command FIFO with its literal lane and of the
# record queue with its geometry lane, at the full 64 and 3 entries
[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
read_slang lnl_pkg.sv lnl_cmd_if.sv lnl_record_if.sv lnl_expect_if.sv lnl_storage.sv lnl_fifo.sv lnl_decode_queues.sv lnl_decode_queues_formal.sv --top lnl_decode_queues_formal
prep -top lnl_decode_queues_formal
flatten
setundef -anyseq

[files]
rtl/lnl_pkg.sv
rtl/lnl_cmd_if.sv
rtl/lnl_record_if.sv
rtl/lnl_expect_if.sv
rtl/lnl_storage.sv
rtl/lnl_fifo.sv
rtl/lnl_decode_queues.sv
formal/lnl_decode_queues_formal.sv
