// Compares the response of a compare unload with its expect word and logs mismatches
module lnl_response_checker
  import lnl_pkg::*;
(
    input  logic               clk,
    input  logic               rst,
           lnl_session_if.unit session,
           lnl_resp_if.sink    resp,
    output logic               log_push,
    output lnl_fail_entry_t    log_entry,
    output logic               response_fail
);

  logic [LNL_OUTPUTS-1:0] mismatch;
  logic                   mismatch_seen;

  assign mismatch      = (resp.data ^ resp.expected) & resp.enable;
  assign mismatch_seen = resp.valid && resp.compare && (mismatch != '0);

  always_ff @(posedge clk) begin
    if (rst) begin
      log_push      <= 1'b0;
      response_fail <= 1'b0;
    end else begin
      log_push <= mismatch_seen && !session.start;
      if (session.start) begin
        response_fail <= 1'b0;
      end else if (mismatch_seen) begin
        response_fail <= 1'b1;
      end
    end
  end

  // Entry data
  always_ff @(posedge clk) begin
    if (mismatch_seen) begin
      log_entry <= '{
          diagnose: resp.diagnose,
          pass: resp.pass,
          pattern: resp.pattern,
          slice: resp.slice,
          mismatch: mismatch
      };
    end
  end

endmodule
