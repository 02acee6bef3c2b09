// Elaboration-only harness of lnl_core with a chosen word shape
module tb_core_lanes
  import lnl_pkg::*;
#(
    parameter int unsigned WORD_W     = 16,
    parameter int unsigned WORD_LANES = 4,
    parameter bit          INFIELD    = 1'b0
);

  logic                                 clk;
  logic                                 rst;
  logic                                 sync_hit;
  logic                                 start_pulse;
  lnl_stream_cfg_t                      stream_cfg;
  lnl_reader_status_t                   reader_status;
  logic                                 stream_error_valid;
  lnl_error_e                           stream_error_code;
  logic                                 decoder_starved;
  logic                                 irq;
  logic                                 busy;
  logic                                 done;
  logic                                 pass;
  logic                                 fail;
  lnl_error_e                           error;
  logic               [           63:0] cycles;
  logic               [ LNL_CHAINS-1:0] scan_in;
  logic               [ LNL_CHAINS-1:0] scan_out;
  logic                                 scan_enable;
  logic               [LNL_DOMAINS-1:0] domain_clk;
  logic               [LNL_OUTPUTS-1:0] chan_out;

  lnl_word_if #(
      .WIDTH(WORD_W),
      .LANES(WORD_LANES)
  ) words ();
  lnl_session_if session ();
  lnl_reg_if bus ();

  assign clk                = 1'b0;
  assign rst                = 1'b1;
  assign sync_hit           = 1'b0;
  assign start_pulse        = 1'b0;
  assign reader_status      = '0;
  assign stream_error_valid = 1'b0;
  assign stream_error_code  = LNL_ERR_NONE;
  assign scan_out           = '0;
  assign words.data         = '0;
  assign words.avail        = '0;
  assign bus.req            = 1'b0;
  assign bus.write          = 1'b0;
  assign bus.addr           = '0;
  assign bus.wdata          = '0;

  lnl_core #(
      .WORD_W    (WORD_W),
      .WORD_LANES(WORD_LANES),
      .INFIELD   (INFIELD)
  ) u_core (
      .clk               (clk),
      .rst               (rst),
      .words             (words),
      .session           (session),
      .sync_hit          (sync_hit),
      .start_pulse       (start_pulse),
      .stream_cfg        (stream_cfg),
      .reader_status     (reader_status),
      .stream_error_valid(stream_error_valid),
      .stream_error_code (stream_error_code),
      .decoder_starved   (decoder_starved),
      .bus               (bus),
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
      .chan_out          (chan_out)
  );

endmodule
