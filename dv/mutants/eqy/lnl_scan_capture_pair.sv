// Scan sequencer and capture clock controller, connected as in lnl_core
module lnl_scan_capture_pair
  import lnl_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst,
           lnl_session_if.unit                       session,
    input  lnl_cfg_t                                 cfg,
           lnl_slice_if.consumer                     slice,
           lnl_record_if.consumer                    rec,
           lnl_expect_if.consumer                    expect_q,
           lnl_unload_if.sequencer                   unload,
           lnl_tp_if.sequencer                       tp,
    input  logic                   [ LNL_CHAINS-1:0] scan_out,
    output logic                   [ LNL_CHAINS-1:0] scan_in,
    output logic                                     scan_enable,
    output logic                                     shift_tick,
    output logic                                     stall_tick,
    output logic                   [LNL_DOMAINS-1:0] domain_clk
);

  lnl_capture_if cap ();

  lnl_scan_sequencer u_scan_sequencer (
      .clk        (clk),
      .rst        (rst),
      .session    (session),
      .cfg        (cfg),
      .slice      (slice),
      .rec        (rec),
      .expect_q   (expect_q),
      .cap        (cap),
      .unload     (unload),
      .tp         (tp),
      .scan_out   (scan_out),
      .scan_in    (scan_in),
      .scan_enable(scan_enable),
      .shift_tick (shift_tick),
      .stall_tick (stall_tick)
  );

  lnl_capture_clock u_capture_clock (
      .clk       (clk),
      .rst       (rst),
      .cap       (cap),
      .domain_clk(domain_clk)
  );

endmodule
