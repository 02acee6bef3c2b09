// Response checker invariants
module lnl_response_checker_chk
  import lnl_pkg::*;
(
    input logic                   clk,
    input logic                   rst,
    input logic                   resp_valid,
    input logic                   resp_compare,
    input logic [LNL_OUTPUTS-1:0] resp_data,
    input logic [LNL_OUTPUTS-1:0] resp_expected,
    input logic [LNL_OUTPUTS-1:0] resp_enable,
    input logic                   mismatch_seen,
    input logic                   start,
    input logic                   log_push,
    input logic [LNL_OUTPUTS-1:0] log_mismatch,
    input logic                   response_fail
);

  a_entry_has_mismatch :
  assert property (@(posedge clk) disable iff (rst) log_push |-> log_mismatch != '0);

  a_mismatch_logged :
  assert property (@(posedge clk) disable iff (rst)
    mismatch_seen && !start |=> log_push && response_fail);

  a_fail_cleared_at_start :
  assert property (@(posedge clk) disable iff (rst) start |=> !response_fail);

  // Coverage
  c_mismatch :
  cover property (@(posedge clk) disable iff (rst) log_push);

  c_mismatch_many_outputs :
  cover property (@(posedge clk) disable iff (rst) log_push && !$onehot(log_mismatch));

  c_difference_not_enabled :
  cover property (@(posedge clk) disable iff (rst)
      resp_valid && resp_compare && ((resp_data ^ resp_expected) & ~resp_enable) != '0);

  c_compare_match :
  cover property (@(posedge clk) disable iff (rst)
      resp_valid && resp_compare && resp_enable != '0 && !mismatch_seen);

endmodule

bind lnl_response_checker lnl_response_checker_chk u_lnl_response_checker_chk (
    .clk          (clk),
    .rst          (rst),
    .resp_valid   (resp.valid),
    .resp_compare (resp.compare),
    .resp_data    (resp.data),
    .resp_expected(resp.expected),
    .resp_enable  (resp.enable),
    .mismatch_seen(mismatch_seen),
    .start        (session.start),
    .log_push     (log_push),
    .log_mismatch (log_entry.mismatch),
    .response_fail(response_fail)
);
