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

  // Package step with the compare mask
  logic [LNL_OUTPUTS-1:0] entered;
  logic [ LNL_LFSR_W-1:0] updated;

  always_comb begin
    entered = data;
    for (int i = 0; i < LNL_OUTPUTS; i++) begin
      if (compare && !enable[i]) begin
        entered[i] = 1'b0;
      end
    end
  end

  assign updated = lnl_lfsr_step(signature, LNL_MISR_POLY) ^ LNL_LFSR_W'(entered);

  a_reset :
  assert property (@(posedge clk) rst |=> (signature == '0));

  a_update :
  assert property (@(posedge clk) disable iff (rst) (!clear && valid) |=> (signature == $past(
      updated
  )));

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
