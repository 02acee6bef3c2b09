// One-step delay on the formal global clock
module lnl_step_formal (
    input      [63:0] now,
    output reg [63:0] held
);

  initial held = 64'd0;

  // Read with read_verilog -formal, the SystemVerilog frontend has no global clock
  always @($global_clock) held <= now;

endmodule
