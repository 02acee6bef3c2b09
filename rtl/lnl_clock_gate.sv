// Integrated clock gate. Synthesis maps it onto the library's ICG cell, and
// simulation and the proofs read the latch and AND below, which behave alike.
module lnl_clock_gate (
    input  logic clk,
    input  logic enable,
    output logic gclk
);

`ifdef SYNTHESIS

  // Scan enable of the cell is tied low, because the partition's scan shift
  // runs through the gate's own enable.
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (enable),
      .SE  (1'b0),
      .GCLK(gclk)
  );

`else

  // The latch is open while clk is low, so the enable can only change then
  // and no pulse is ever cut short.
  logic enable_latched;

  always_latch begin
    if (!clk) begin
      enable_latched = enable;
    end
  end

  assign gclk = clk & enable_latched;

`endif

endmodule
