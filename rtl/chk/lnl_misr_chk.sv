// Assertions of the MISR
module lnl_misr_chk
  import lnl_pkg::*;
(
    input logic                  clk,
    input logic                  rst,
    input logic                  clear,
    input logic                  valid,
    input logic [LNL_LFSR_W-1:0] signature
);

  a_clear :
  assert property (@(posedge clk) disable iff (rst) clear |=> (signature == '0));

  a_hold :
  assert property (@(posedge clk) disable iff (rst) (!clear && !valid) |=> (signature == $past(
      signature
  )));

endmodule

bind lnl_misr lnl_misr_chk u_chk (
    .clk      (clk),
    .rst      (rst),
    .clear    (clear),
    .valid    (resp.valid),
    .signature(signature)
);
