# Unbounded equivalence of lnl_rf_fifo with lnl_fifo on the macro's model, at
# width 2 and depths 4, 5 (pointers wrap short of a power of two) and 8
[tasks]
depth4
depth5
depth8

[options]
mode prove

[engines]
abc pdr

[script]
depth4: read_slang --no-synthesis-define fakeregfile_64x64.sv lnl_rf_storage.sv lnl_rf_fifo.sv lnl_storage.sv lnl_fifo.sv lnl_rf_fifo_formal.sv --top lnl_rf_fifo_formal -G WIDTH=2 -G DEPTH=4
depth5: read_slang --no-synthesis-define fakeregfile_64x64.sv lnl_rf_storage.sv lnl_rf_fifo.sv lnl_storage.sv lnl_fifo.sv lnl_rf_fifo_formal.sv --top lnl_rf_fifo_formal -G WIDTH=2 -G DEPTH=5
depth8: read_slang --no-synthesis-define fakeregfile_64x64.sv lnl_rf_storage.sv lnl_rf_fifo.sv lnl_storage.sv lnl_fifo.sv lnl_rf_fifo_formal.sv --top lnl_rf_fifo_formal -G WIDTH=2 -G DEPTH=8
prep -top lnl_rf_fifo_formal

[files]
rtl/fakeregfile_64x64.sv
rtl/lnl_rf_storage.sv
rtl/lnl_rf_fifo.sv
rtl/lnl_storage.sv
rtl/lnl_fifo.sv
formal/lnl_rf_fifo_formal.sv
