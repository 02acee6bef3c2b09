// Clock-side checks of the TAP request handshake and its register-bus requests
module lnl_tap_bridge_chk (
    input logic clk,
    input logic rst,
    input logic request_sync,
    input logic acknowledge,
    input logic bus_req,
    input logic bus_refuse,
    input logic bus_ack,
    input logic bus_error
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
  wire  inactive = rst || reset_q || !reset_seen;

  logic outstanding;

  always_ff @(posedge clk) begin
    if (rst) begin
      outstanding <= 1'b0;
    end else if (bus_req) begin
      outstanding <= 1'b1;
    end else if (bus_ack) begin
      outstanding <= 1'b0;
    end
  end

  // One request per handshake
  a_req_needs_request :
  assert property (@(posedge clk) disable iff (inactive) bus_req |-> $past(
      request_sync && !acknowledge
  ));
  a_req_single :
  assert property (@(posedge clk) disable iff (inactive) bus_req |-> !outstanding);
  a_req_pulse :
  assert property (@(posedge clk) disable iff (inactive) bus_req |=> !bus_req);
  a_never_refused :
  assert property (@(posedge clk) disable iff (inactive) bus_req |-> !bus_refuse);

  // Acknowledge order
  a_ack_rise :
  assert property (@(posedge clk) disable iff (inactive) $rose(
      acknowledge
  ) |-> $past(
      request_sync && bus_ack
  ));
  a_ack_fall :
  assert property (@(posedge clk) disable iff (inactive) $fell(
      acknowledge
  ) |-> $past(
      !request_sync
  ));
  a_no_request_while_ack :
  assert property (@(posedge clk) disable iff (inactive) acknowledge |-> !bus_req && !outstanding);

  // Coverage
  c_refused :
  cover property (@(posedge clk) disable iff (inactive) bus_ack && bus_error);

  c_accepted :
  cover property (@(posedge clk) disable iff (inactive) bus_ack && !bus_error);

  c_ack_waits_for_release :
  cover property (@(posedge clk) disable iff (inactive) acknowledge && request_sync);

  c_reset_in_request :
  cover property (@(posedge clk) rst && reset_seen && (outstanding || acknowledge));

endmodule

bind lnl_tap_bridge lnl_tap_bridge_chk u_lnl_tap_bridge_chk (
    .clk         (clk),
    .rst         (rst),
    .request_sync(request_sync),
    .acknowledge (acknowledge),
    .bus_req     (bus.req),
    .bus_refuse  (bus.refuse),
    .bus_ack     (bus.ack),
    .bus_error   (bus.error)
);
