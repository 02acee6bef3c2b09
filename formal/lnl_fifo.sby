# Unbounded proofs at width 4, depth 4 and depth 3 (the record queue's
# depth, so the pointers wrap short of a power of two)
[tasks]
depth4
depth3

[options]
mode prove

[engines]
abc pdr

[script]
depth4: read_slang -D FORMAL lnl_storage.sv lnl_fifo.sv lnl_fifo_formal_chk.sv lnl_fifo_formal.sv --top lnl_fifo_formal -G WIDTH=4 -G DEPTH=4
depth3: read_slang -D FORMAL lnl_storage.sv lnl_fifo.sv lnl_fifo_formal_chk.sv lnl_fifo_formal.sv --top lnl_fifo_formal -G WIDTH=4 -G DEPTH=3
prep -top lnl_fifo_formal
delete c:*u_formal_chk.a_*

[files]
rtl/lnl_storage.sv
rtl/lnl_fifo.sv
rtl/chk/lnl_fifo_formal_chk.sv
formal/lnl_fifo_formal.sv
