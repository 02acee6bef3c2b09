// Session controller of the tester build with any inputs and from any state:
// the broadcast never shows armed and running together
module lnl_session_armed_running
  import lnl_pkg::*;
(
    input logic                             clk,
    input logic                             rst,
    input logic                             start_req,
    input logic                             start_pulse,
    input logic                             start_allowed,
    input logic                             abort_req,
    input logic                             clear_req,
    input lnl_cfg_t                         cfg,
    input lnl_geometry_t                    active_geometry,
    input logic                             sync_hit,
    input logic                             error_valid,
    input lnl_error_e                       error_code,
    input logic                             stream_error_valid,
    input lnl_error_e                       stream_error_code,
    input logic                             reader_draining,
    input logic                             shift_tick,
    input logic                             stall_tick,
          lnl_resp_if.sink                  resp,
    input logic            [LNL_LFSR_W-1:0] misr,
    input logic                             response_fail
);

  lnl_session_if session ();

  logic                        armed;
  logic                        running;
  logic                        busy;
  logic                        done;
  logic                        pass;
  logic                        fail;
  lnl_error_e                  error;
  logic                        lbist_match;
  logic                        final_match;
  logic       [          63:0] cycles;
  logic       [          31:0] patterns;
  logic       [          31:0] stalls;
  logic       [          31:0] shifts;
  logic       [LNL_LFSR_W-1:0] lbist_misr;

  lnl_session_controller #(
      .INFIELD(1'b0)
  ) u_session_controller (
      .clk               (clk),
      .rst               (rst),
      .session           (session),
      .start_req         (start_req),
      .start_pulse       (start_pulse),
      .start_allowed     (start_allowed),
      .abort_req         (abort_req),
      .clear_req         (clear_req),
      .cfg               (cfg),
      .active_geometry   (active_geometry),
      .sync_hit          (sync_hit),
      .error_valid       (error_valid),
      .error_code        (error_code),
      .stream_error_valid(stream_error_valid),
      .stream_error_code (stream_error_code),
      .reader_draining   (reader_draining),
      .shift_tick        (shift_tick),
      .stall_tick        (stall_tick),
      .resp              (resp),
      .misr              (misr),
      .response_fail     (response_fail),
      .armed             (armed),
      .running           (running),
      .busy              (busy),
      .done              (done),
      .pass              (pass),
      .fail              (fail),
      .error             (error),
      .lbist_match       (lbist_match),
      .final_match       (final_match),
      .cycles            (cycles),
      .patterns          (patterns),
      .stalls            (stalls),
      .shifts            (shifts),
      .lbist_misr        (lbist_misr)
  );

  always_comb begin
    a_armed_or_running : assert final (!(session.armed && session.running));
  end

endmodule
