// ASAP7 clock-gate cell for Verilator, which can't take the cell's own model

// The latch and the AND are continuous assignments, so that flops on GCLK see
// their edge in the same delta as flops on CLK
module ICGx1_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);

  logic enable_latched;

  always_latch begin
    if (!CLK) begin
      enable_latched = ENA | SE;
    end
  end

  assign GCLK = CLK & enable_latched;

endmodule
