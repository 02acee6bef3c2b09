// Assertions of the MISR
module lnl_misr_chk
  import lnl_pkg::*;
(
    input logic                   clk,
    input logic                   rst,
    input logic                   clear,
    input logic                   valid,
    input logic                   compare,
    input logic [LNL_OUTPUTS-1:0] data,
    input logic [LNL_OUTPUTS-1:0] enable,
    input logic [ LNL_LFSR_W-1:0] signature
);

  a_clear :
  assert property (@(posedge clk) disable iff (rst) clear |=> (signature == '0));

  a_hold :
  assert property (@(posedge clk) disable iff (rst) (!clear && !valid) |=> (signature == $past(
      signature
  )));

  // Coverage
  c_compare_gated :
  cover property (@(posedge clk) disable iff (rst) valid && compare && (data & ~enable) != '0);

  c_clear_and_valid :
  cover property (@(posedge clk) disable iff (rst) clear && valid);

endmodule

bind lnl_misr lnl_misr_chk u_chk (
    .clk      (clk),
    .rst      (rst),
    .clear    (clear),
    .valid    (resp.valid),
    .compare  (resp.compare),
    .data     (resp.data),
    .enable   (resp.enable),
    .signature(signature)
);
