// Simulation model of the ASAP7 platform's 64-by-64 register-file macro,
// written from its LEF and liberty. Synthesis reads the liberty instead.
//
// Both ports are synchronous. A write stores the bits selected by wmask_in on
// the rising edge of wclk. A read samples raddr_in on the rising edge of rclk
// while ren_in is high, and rdata_out holds that word until the next such
// edge. A read of the word being written on the same edge returns the old
// word: the liberty times rdata_out from rclk only, with no arc from wclk or
// wdata_in, so the output can only carry what the array held before the edge.
// A word never written reads as whatever the array powered up with.
`ifndef SYNTHESIS
module fakeregfile_64x64 (
    output logic [63:0] rdata_out,
    input  logic [ 5:0] raddr_in,
    input  logic        ren_in,
    input  logic        rclk,
    input  logic [ 5:0] waddr_in,
    input  logic        wen_in,
    input  logic [63:0] wmask_in,
    input  logic [63:0] wdata_in,
    input  logic        wclk
);

  logic [63:0] mem[64];

  // Masked write
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Registered read
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
`endif
