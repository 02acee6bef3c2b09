// lnl_misr against a shadow signature stepped by the package function, for
// any clear and response
module lnl_misr_formal
  import lnl_pkg::*;
(
    input logic                   clk,
    input logic                   rst,
    input logic                   clear,
    input logic                   valid,
    input logic                   compare,
    input logic [LNL_OUTPUTS-1:0] data,
    input logic [LNL_OUTPUTS-1:0] enable,
    input logic [LNL_OUTPUTS-1:0] expected,
    input logic [           15:0] pattern
);

  localparam int unsigned Width = LNL_LFSR_W;

  lnl_resp_if resp ();

  logic [Width-1:0] signature;

  assign resp.valid       = valid;
  assign resp.data        = data;
  assign resp.compare     = compare;
  assign resp.expected    = expected;
  assign resp.enable      = enable;
  assign resp.pattern     = pattern;
  assign resp.slice       = '0;
  assign resp.lbist_end   = 1'b0;
  assign resp.final_shift = 1'b0;

  lnl_misr u_dut (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear),
      .resp     (resp.sink),
      .signature(signature)
  );

  // Reset first
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end
  end

  // Shadow signature: a compare pattern enters only its enabled outputs
  logic [Width-1:0] shadow;
  logic [LNL_OUTPUTS-1:0] entered;

  always_comb begin
    entered = data;
    for (int i = 0; i < LNL_OUTPUTS; i++) begin
      if (compare && !enable[i]) begin
        entered[i] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      shadow <= '0;
    end else if (valid) begin
      shadow <= lnl_lfsr_step(shadow, LNL_MISR_POLY) ^ Width'(entered);
    end
  end

  always_comb begin
    if (started) begin
      a_signature : assert (signature == shadow);
    end
    a_same_polynomial : assert (LNL_MISR_POLY == LNL_LFSR_POLY);
  end

endmodule
