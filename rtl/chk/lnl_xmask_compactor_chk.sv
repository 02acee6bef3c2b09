// Compactor invariants
module lnl_xmask_compactor_chk
  import lnl_pkg::*;
(
    input logic                   clk,
    input logic                   rst,
    input logic [ LNL_CHAINS-1:0] scan_out,
    input logic                   sample,
    input logic                   sample_last,
    input logic [ LNL_CHAINS-1:0] mask,
    input logic                   captured_valid,
    input logic [ LNL_CHAINS-1:0] captured,
    input logic                   resp_valid,
    input logic [LNL_OUTPUTS-1:0] resp_data,
    input logic                   resp_last_pulse,
    input logic [LNL_OUTPUTS-1:0] chan_out
);

  // Reference compaction, written from the output offsets per chain group
  function automatic logic [LNL_OUTPUTS-1:0] compact(logic [LNL_CHAINS-1:0] chains);
    logic [LNL_OUTPUTS-1:0] outputs;
    int unsigned q;
    int unsigned r;
    int unsigned d1;
    int unsigned d2;
    outputs = '0;
    for (int unsigned c = 0; c < LNL_CHAINS; c++) begin
      q  = c / 16;
      r  = c % 16;
      d1 = (q < 13) ? 1 : 2;
      d2 = (q < 13) ? q + 2 : q - 9;
      if (chains[c]) begin
        outputs[r] ^= 1'b1;
        outputs[(r+d1)%16] ^= 1'b1;
        outputs[(r+d2)%16] ^= 1'b1;
      end
    end
    return outputs;
  endfunction

  // Masked chains are zero before any XOR
  a_masked_zero :
  assert property (@(posedge clk) disable iff (rst) sample |=> (captured & $past(mask)) == '0);

  // Response timing
  a_response_latency :
  assert property (@(posedge clk) disable iff (rst) sample |=> captured_valid ##1 resp_valid);
  a_response_origin :
  assert property (@(posedge clk) disable iff (rst) resp_valid |-> $past(sample, 2));

  // The last pulse follows the last unload sample and leads its response
  a_last_sample_pulse :
  assert property (@(posedge clk) disable iff (rst) sample && sample_last |=> resp_last_pulse);
  a_last_pulse_origin :
  assert property (@(posedge clk) disable iff (rst) resp_last_pulse |-> $past(
      sample && sample_last
  ));
  a_last_pulse_then_response :
  assert property (@(posedge clk) disable iff (rst) resp_last_pulse |=> resp_valid);

  // Only unmasked chains reach the outputs
  a_masked_never_seen :
  assert property (@(posedge clk) disable iff (rst) resp_valid |-> resp_data == compact(
      $past(scan_out, 2) & ~$past(mask, 2)
  ));

  // chan_out holds between unload shifts
  a_chan_out_holds :
  assert property (@(posedge clk) disable iff (rst) !resp_valid && !$past(
      rst
  ) |-> $stable(
      chan_out
  ));

  // Coverage
  c_masked_one :
  cover property (@(posedge clk) disable iff (rst) sample && (scan_out & mask) != '0);

  c_all_masked :
  cover property (@(posedge clk) disable iff (rst) sample && mask == '1);

  c_none_masked :
  cover property (@(posedge clk) disable iff (rst) sample && mask == '0);

endmodule

bind lnl_xmask_compactor lnl_xmask_compactor_chk u_lnl_xmask_compactor_chk (
    .clk            (clk),
    .rst            (rst),
    .scan_out       (scan_out),
    .sample         (unload.sample),
    .sample_last    (unload.last_shift),
    .mask           (unload.mask),
    .captured_valid (captured_valid),
    .captured       (captured),
    .resp_valid     (response_valid),
    .resp_data      (resp.data),
    .resp_last_pulse(resp.last_pulse),
    .chan_out       (chan_out)
);
