// Response checker invariants
module lnl_response_checker_chk
  import lnl_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst,
    input logic                                  resp_valid,
    input logic                                  resp_compare,
    input logic            [    LNL_OUTPUTS-1:0] resp_data,
    input logic            [    LNL_OUTPUTS-1:0] resp_expected,
    input logic            [    LNL_OUTPUTS-1:0] resp_enable,
    input logic                                  resp_diagnose,
    input logic            [     LNL_PASS_W-1:0] resp_pass,
    input logic            [               15:0] resp_pattern,
    input logic            [LNL_SLICE_IDX_W-1:0] resp_slice,
    input logic                                  mismatch_seen,
    input logic                                  start,
    input logic                                  log_push,
    input lnl_fail_entry_t                       log_entry,
    input logic                                  response_fail
);

  // Entry of the response in this cycle
  lnl_fail_entry_t response_entry;

  assign response_entry = '{
          diagnose: resp_diagnose,
          pass: resp_pass,
          pattern: resp_pattern,
          slice: resp_slice,
          mismatch: (resp_data ^ resp_expected) & resp_enable
      };

  a_entry_has_mismatch :
  assert property (@(posedge clk) disable iff (rst) log_push |-> log_entry.mismatch != '0);

  a_mismatch_logged :
  assert property (@(posedge clk) disable iff (rst)
    mismatch_seen && !start |=> log_push && response_fail);

  a_entry_fields :
  assert property (@(posedge clk) disable iff (rst) mismatch_seen |=> log_entry == $past(
      response_entry
  ));

  a_ordinary_pass_zero :
  assert property (@(posedge clk) disable iff (rst) resp_valid && !resp_diagnose |-> resp_pass == '0);

  a_fail_cleared_at_start :
  assert property (@(posedge clk) disable iff (rst) start |=> !response_fail);

  // Coverage
  c_mismatch :
  cover property (@(posedge clk) disable iff (rst) log_push);

  c_mismatch_many_outputs :
  cover property (@(posedge clk) disable iff (rst) log_push && !$onehot(log_entry.mismatch));

  c_difference_not_enabled :
  cover property (@(posedge clk) disable iff (rst)
      resp_valid && resp_compare && ((resp_data ^ resp_expected) & ~resp_enable) != '0);

  c_compare_match :
  cover property (@(posedge clk) disable iff (rst)
      resp_valid && resp_compare && resp_enable != '0 && !mismatch_seen);

  c_diagnosis_mismatch :
  cover property (@(posedge clk) disable iff (rst) log_push && log_entry.diagnose);

  c_diagnosis_mismatch_later_pass :
  cover property (@(posedge clk) disable iff (rst)
      log_push && log_entry.diagnose && log_entry.pass != '0);

endmodule

bind lnl_response_checker lnl_response_checker_chk u_lnl_response_checker_chk (
    .clk          (clk),
    .rst          (rst),
    .resp_valid   (resp.valid),
    .resp_compare (resp.compare),
    .resp_data    (resp.data),
    .resp_expected(resp.expected),
    .resp_enable  (resp.enable),
    .resp_diagnose(resp.diagnose),
    .resp_pass    (resp.pass),
    .resp_pattern (resp.pattern),
    .resp_slice   (resp.slice),
    .mismatch_seen(mismatch_seen),
    .start        (session.start),
    .log_push     (log_push),
    .log_entry    (log_entry),
    .response_fail(response_fail)
);
