// Latch-based clock gate. The latch is open while clk is low, so the enable
// can only change then and no pulse is ever cut short.
module lnl_clock_gate (
    input  logic clk,
    input  logic enable,
    output logic gclk
);

  logic enable_latched;

  always_latch begin
    if (!clk) begin
      enable_latched = enable;
    end
  end

  assign gclk = clk & enable_latched;

endmodule
