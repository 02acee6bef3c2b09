// 64-bit internal-XOR MISR over the compacted responses
module lnl_misr
  import lnl_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst,
    input  logic                             clear,
           lnl_resp_if.sink                  resp,
    output logic            [LNL_LFSR_W-1:0] signature
);

  logic [LNL_OUTPUTS-1:0] data;
  logic [ LNL_LFSR_W-1:0] shifted;

  // Outputs without a compare enable enter as zero in a compare pattern
  assign data = resp.compare ? (resp.data & resp.enable) : resp.data;
  assign shifted = lnl_lfsr_step(signature, LNL_MISR_POLY);

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      signature <= '0;
    end else if (resp.valid) begin
      signature <= shifted ^ {{(LNL_LFSR_W - LNL_OUTPUTS) {1'b0}}, data};
    end
  end

endmodule
