// Session controller invariants
module lnl_session_controller_chk
  import lnl_pkg::*;
(
    input logic                         clk,
    input logic                         rst,
    input logic       [            2:0] state,
    input logic       [LNL_PHASE_W-1:0] phase,
    input logic                         start,
    input logic                         armed,
    input logic                         running,
    input logic                         stop,
    input logic                         error_now,
    input logic                         reader_idle,
    input logic                         in_session,
    input logic                         done,
    input logic                         pass,
    input logic                         fail,
    input lnl_error_e                   error
);

  localparam logic [2:0] STATE_ARMED = 3'd1;
  localparam logic [2:0] STATE_STOPPING = 3'd4;
  localparam logic [2:0] STATE_LAST = 3'd5;

  logic done_in_session;

  // Done seen since the last start
  always_ff @(posedge clk) begin
    if (rst || start) begin
      done_in_session <= 1'b0;
    end else if (done && !$past(done)) begin
      done_in_session <= 1'b1;
    end
  end

  a_state_legal :
  assert property (@(posedge clk) disable iff (rst) state <= STATE_LAST);

  a_phase_steps :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> phase == $past(phase) + 1'b1);

  // Start only out of armed, on phase 3
  a_start_when_armed :
  assert property (@(posedge clk) disable iff (rst) start |-> $past(state) == STATE_ARMED);
  a_start_phase :
  assert property (@(posedge clk) disable iff (rst) start |-> phase == LNL_PHASE_START);
  a_start_then_running :
  assert property (@(posedge clk) disable iff (rst) start && !error_now |=> running && !armed);

  a_armed_or_running :
  assert property (@(posedge clk) disable iff (rst) !(armed && running));

  // One done per session
  a_done_once :
  assert property (@(posedge clk) disable iff (rst) done && !$past(
      done
  ) && !$past(
      rst
  ) |-> !$past(
      done_in_session
  ));

  // Error to stop and done
  a_error_stops :
  assert property (@(posedge clk) disable iff (rst)
    in_session && error_now |=> stop && (state == STATE_STOPPING));
  a_stopped_done :
  assert property (@(posedge clk) disable iff (rst)
    (state == STATE_STOPPING) && reader_idle |=> done && !running && (error != LNL_ERR_NONE));
  a_done_after_drain :
  assert property (@(posedge clk) disable iff (rst) done && !$past(
      done
  ) && !$past(
      rst
  ) |-> $past(
      reader_idle
  ));

  // Outcome
  a_pass_or_fail :
  assert property (@(posedge clk) disable iff (rst) !(pass && fail));
  a_outcome_with_done :
  assert property (@(posedge clk) disable iff (rst) (pass || fail) |-> done);
  a_no_outcome_after_error :
  assert property (@(posedge clk) disable iff (rst) (error != LNL_ERR_NONE) |-> !pass && !fail);

endmodule

bind lnl_session_controller lnl_session_controller_chk u_lnl_session_controller_chk (
    .clk        (clk),
    .rst        (rst),
    .state      (state),
    .phase      (phase),
    .start      (session.start),
    .armed      (armed),
    .running    (running),
    .stop       (stop),
    .error_now  (error_now),
    .reader_idle(reader_idle),
    .in_session (in_session),
    .done       (done),
    .pass       (pass),
    .fail       (fail),
    .error      (error)
);
