// Tester ingress with a session broadcast that never shows armed and running
// together, which m02.sby proves of lnl_session_controller. Armed is dropped
// while running, so such a broadcast passes unchanged.
module lnl_tester_ingress_legal
  import lnl_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst,
    input  logic               [LNL_CHANNELS-1:0] chan_in,
           lnl_session_if.unit                    session_in,
    output logic                                  sync_hit,
    output logic                                  taken,
    output logic                                  dropped,
           lnl_word_if.source                     words
);

  lnl_session_if session ();

  assign session.phase          = session_in.phase;
  assign session.armed          = session_in.armed && !session_in.running;
  assign session.start          = session_in.start;
  assign session.running        = session_in.running;
  assign session.stop           = session_in.stop;
  assign session.ended          = session_in.ended;
  assign session.lbist_active   = session_in.lbist_active;
  assign session.lbist_patterns = session_in.lbist_patterns;
  assign session.lbist_only     = session_in.lbist_only;
  assign session.lbist_geometry = session_in.lbist_geometry;

  lnl_tester_ingress u_tester_ingress (
      .clk     (clk),
      .rst     (rst),
      .chan_in (chan_in),
      .session (session),
      .sync_hit(sync_hit),
      .taken   (taken),
      .dropped (dropped),
      .words   (words)
  );

endmodule
