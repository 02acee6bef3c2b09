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
    input logic                   diagnose,
    input logic [ LNL_PASS_W-1:0] pass,
    input logic                   captured_valid,
    input logic [ LNL_CHAINS-1:0] captured,
    input logic                   resp_valid,
    input logic [LNL_OUTPUTS-1:0] resp_data,
    input logic                   resp_diagnose,
    input logic [ LNL_PASS_W-1:0] resp_pass,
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

  // Chains 16 * group to 16 * group + 15, output r from chain 16 * group + r
  function automatic logic [LNL_OUTPUTS-1:0] chain_group(logic [LNL_CHAINS-1:0] chains,
                                                         logic [LNL_PASS_W-1:0] group);
    logic [LNL_OUTPUTS-1:0] outputs;
    for (int unsigned r = 0; r < LNL_OUTPUTS; r++) begin
      outputs[r] = chains[LNL_OUTPUTS*group+r];
    end
    return outputs;
  endfunction

  // Reference outputs of the shift being sampled
  logic [ LNL_CHAINS-1:0] unmasked;
  logic [LNL_OUTPUTS-1:0] shift_compacted;
  logic [LNL_OUTPUTS-1:0] shift_bypassed;
  logic [LNL_OUTPUTS-1:0] shift_group_mask;

  assign unmasked         = scan_out & ~mask;
  assign shift_compacted  = compact(unmasked);
  assign shift_bypassed   = chain_group(unmasked, pass);
  assign shift_group_mask = chain_group(mask, pass);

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
  assert property (@(posedge clk) disable iff (rst)
      resp_valid && !resp_diagnose |-> resp_data == $past(
      shift_compacted, 2
  ));

  // Diagnosis bypass, output r from chain 16 * pass + r after the mask
  a_diagnosis_bypass :
  assert property (@(posedge clk) disable iff (rst)
      resp_valid && resp_diagnose |-> resp_data == $past(
      shift_bypassed, 2
  ));
  a_diagnosis_masked_zero :
  assert property (@(posedge clk) disable iff (rst)
      resp_valid && resp_diagnose |-> (resp_data & $past(
      shift_group_mask, 2
  )) == '0);

  // Diagnosis context travels with its shift
  a_diagnose_context :
  assert property (@(posedge clk) disable iff (rst) resp_valid |-> resp_diagnose == $past(
      diagnose, 2
  ));
  a_pass_context :
  assert property (@(posedge clk) disable iff (rst) resp_valid |-> resp_pass == $past(pass, 2));
  a_ordinary_pass_zero :
  assert property (@(posedge clk) disable iff (rst) sample && !diagnose |-> pass == '0);
  a_ordinary_response_pass_zero :
  assert property (@(posedge clk) disable iff (rst)
      resp_valid && !resp_diagnose |-> resp_pass == '0);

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

  c_diagnosis_shift :
  cover property (@(posedge clk) disable iff (rst) resp_valid && resp_diagnose && resp_data != '0);

  c_diagnosis_last_group :
  cover property (@(posedge clk) disable iff (rst)
      resp_valid && resp_diagnose && resp_pass == LNL_PASS_W'(LNL_PASSES_MAX - 1));

  c_diagnosis_masked_one :
  cover property (@(posedge clk) disable iff (rst) sample && diagnose && chain_group(
      scan_out & mask, pass
  ) != '0);

  c_diagnosis_after_ordinary :
  cover property (@(posedge clk) disable iff (rst) resp_valid && resp_diagnose && $past(
      resp_valid && !resp_diagnose
  ));

endmodule

bind lnl_xmask_compactor lnl_xmask_compactor_chk u_lnl_xmask_compactor_chk (
    .clk            (clk),
    .rst            (rst),
    .scan_out       (scan_out),
    .sample         (unload.sample),
    .sample_last    (unload.last_shift),
    .mask           (unload.mask),
    .diagnose       (unload.diagnose),
    .pass           (unload.pass),
    .captured_valid (captured_valid),
    .captured       (captured),
    .resp_valid     (response_valid),
    .resp_data      (resp.data),
    .resp_diagnose  (resp.diagnose),
    .resp_pass      (resp.pass),
    .resp_last_pulse(resp.last_pulse),
    .chan_out       (chan_out)
);
