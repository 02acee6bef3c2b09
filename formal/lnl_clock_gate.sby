# Unbounded proof with clk modelled as a free input (multiclock), all four
# gates of lnl_capture_clock
[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_verilog -sv -formal lnl_step_formal.sv
read_slang -U SYNTHESIS lnl_pkg.sv lnl_capture_if.sv lnl_clock_gate.sv lnl_capture_clock.sv lnl_clock_gate_formal.sv --top lnl_clock_gate_formal
prep -top lnl_clock_gate_formal

[files]
formal/lnl_step_formal.sv
rtl/lnl_pkg.sv
rtl/lnl_capture_if.sv
rtl/lnl_clock_gate.sv
rtl/lnl_capture_clock.sv
formal/lnl_clock_gate_formal.sv
