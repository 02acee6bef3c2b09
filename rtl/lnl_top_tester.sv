// Tester build: TAP access, 16-channel ingress and the shared core
module lnl_top_tester
  import lnl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic tck,
    input  logic tms,
    input  logic tdi,
    output logic tdo,
    input  logic trst_n,

    input  logic [LNL_CHANNELS-1:0] chan_in,
    output logic [ LNL_OUTPUTS-1:0] chan_out,

    output logic [ LNL_CHAINS-1:0] scan_in,
    input  logic [ LNL_CHAINS-1:0] scan_out,
    output logic                   scan_enable,
    output logic [LNL_DOMAINS-1:0] domain_clk,
    output logic [LNL_TP_GROUPS-1:0] tp_enable
);

  logic                   rst;
  logic                   sync_hit;

  // Tick statistics for the testbench
  logic                   tick_taken;
  logic                   tick_dropped;

  // In-field and safety-manager outputs of the core, unused in this build
  lnl_stream_cfg_t        stream_cfg;
  logic                   decoder_starved;
  logic                   irq;
  logic                   busy;
  logic                   done;
  logic                   pass;
  logic                   fail;
  lnl_error_e             error;
  logic            [63:0] cycles;

  lnl_word_if #(
      .WIDTH(LNL_CHANNELS),
      .LANES(LNL_WORD_LANES_MAX)
  ) words ();
  lnl_session_if session ();
  lnl_reg_if reg_bus ();

  lnl_reset_sync u_reset_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .rst  (rst)
  );

  lnl_jtag_tap u_jtag_tap (
      .clk   (clk),
      .rst   (rst),
      .rst_n (rst_n),
      .tck   (tck),
      .trst_n(trst_n),
      .tms   (tms),
      .tdi   (tdi),
      .tdo   (tdo),
      .bus   (reg_bus)
  );

  lnl_tester_ingress u_tester_ingress (
      .clk     (clk),
      .rst     (rst),
      .chan_in (chan_in),
      .session (session),
      .sync_hit(sync_hit),
      .taken   (tick_taken),
      .dropped (tick_dropped),
      .words   (words)
  );

  lnl_core #(
      .WORD_W    (LNL_CHANNELS),
      .WORD_LANES(LNL_WORD_LANES_MAX),
      .INFIELD   (1'b0)
  ) u_core (
      .clk               (clk),
      .rst               (rst),
      .words             (words),
      .session           (session),
      .sync_hit          (sync_hit),
      .start_pulse       (1'b0),
      .stream_cfg        (stream_cfg),
      .reader_status     ('0),
      .stream_error_valid(1'b0),
      .stream_error_code (LNL_ERR_NONE),
      .decoder_starved   (decoder_starved),
      .bus               (reg_bus),
      .irq               (irq),
      .busy              (busy),
      .done              (done),
      .pass              (pass),
      .fail              (fail),
      .error             (error),
      .cycles            (cycles),
      .scan_in           (scan_in),
      .scan_out          (scan_out),
      .scan_enable       (scan_enable),
      .domain_clk        (domain_clk),
      .chan_out          (chan_out),
      .tp_enable         (tp_enable)
  );

endmodule
