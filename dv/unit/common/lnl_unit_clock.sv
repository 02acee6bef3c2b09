// Free-running testbench clock, low for the first half period
module lnl_unit_clock #(
    parameter realtime PERIOD = 10.0
) (
    output logic clk
);

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

endmodule
