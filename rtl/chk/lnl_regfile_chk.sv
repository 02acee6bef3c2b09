// Register bus and locking checks of the register file
module lnl_regfile_chk
  import lnl_pkg::*;
(
    input logic     clk,
    input logic     rst,
    input logic     req,
    input logic     ack,
    input logic     error,
    input logic     session_busy,
    input lnl_cfg_t cfg,
    input logic     start_req,
    input logic     abort_req,
    input logic     clear_req,
    input logic     fail_log_pop
);

  // Synchronizer outputs are random until the first reset reaches them, and
  // $past looks one edge back, so we also wait one edge after every reset
  bit   reset_seen = 1'b0;
  logic reset_q;
  always_ff @(posedge clk) begin
    reset_q <= rst;
    if (rst) begin
      reset_seen <= 1'b1;
    end
  end
  wire inactive = rst || reset_q || !reset_seen;

  // Bus protocol
  a_one_outstanding :
  assert property (@(posedge clk) disable iff (inactive) req |=> !req);
  a_ack_follows_req :
  assert property (@(posedge clk) disable iff (inactive) req |=> ack);
  a_ack_only_after_req :
  assert property (@(posedge clk) disable iff (inactive) ack |-> $past(req));
  a_error_with_ack :
  assert property (@(posedge clk) disable iff (inactive) error |-> ack);

  // Strobes come with an accepted write
  a_strobe_with_ack :
  assert property (@(posedge clk) disable iff (inactive)
      (start_req || abort_req || clear_req || fail_log_pop) |-> ack && !error);
  a_start_idle :
  assert property (@(posedge clk) disable iff (inactive) start_req |-> !$past(session_busy));

  // Locked configuration
  a_locked :
  assert property (@(posedge clk) disable iff (inactive) $past(session_busy) |-> $stable(cfg));

endmodule

bind lnl_regfile lnl_regfile_chk u_lnl_regfile_chk (
    .clk         (clk),
    .rst         (rst),
    .req         (bus.req),
    .ack         (bus.ack),
    .error       (bus.error),
    .session_busy(session_busy),
    .cfg         (cfg),
    .start_req   (start_req),
    .abort_req   (abort_req),
    .clear_req   (clear_req),
    .fail_log_pop(fail_log_pop)
);
