// Behaviour of the ASAP7 integrated clock gate for the Verilator netlist run.
// Its Liberty view has no function that Yosys reads, and its Verilog model
// uses a primitive that Verilator does not take.
module ICGx1_ASAP7_75t_R (
    input  CLK,
    input  ENA,
    input  SE,
    output GCLK
);

  reg enable_latched;

  always @* begin
    if (!CLK) begin
      enable_latched = ENA | SE;
    end
  end

  assign GCLK = CLK & enable_latched;

endmodule
