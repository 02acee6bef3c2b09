// In-field build: APB4 access, AXI4 stream reader and the shared core
module lnl_top_infield
  import lnl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4 read address
    output logic [  LNL_AXI_ID_W-1:0] arid,
    output logic [LNL_AXI_ADDR_W-1:0] araddr,
    output logic [ LNL_AXI_LEN_W-1:0] arlen,
    output logic [               2:0] arsize,
    output logic [               1:0] arburst,
    output logic [               3:0] arcache,
    output logic [               2:0] arprot,
    output logic                      arvalid,
    input  logic                      arready,

    // AXI4 read data
    input  logic [  LNL_AXI_ID_W-1:0] rid,
    input  logic [LNL_AXI_DATA_W-1:0] rdata,
    input  logic [               1:0] rresp,
    input  logic                      rlast,
    input  logic                      rvalid,
    output logic                      rready,

    // APB4
    input  logic                      psel,
    input  logic                      penable,
    input  logic                      pwrite,
    input  logic [LNL_APB_ADDR_W-1:0] paddr,
    input  logic [LNL_REG_DATA_W-1:0] pwdata,
    input  logic [               3:0] pstrb,
    input  logic [               2:0] pprot,
    output logic [LNL_REG_DATA_W-1:0] prdata,
    output logic                      pready,
    output logic                      pslverr,
    output logic                      irq,

    // Safety manager
    input  logic        sm_start,
    output logic        sm_busy,
    output logic        sm_done,
    output logic        sm_pass,
    output logic        sm_fail,
    output logic [ 3:0] sm_error,
    output logic [63:0] sm_cycles,

    // Partition
    output logic [ LNL_CHAINS-1:0] scan_in,
    input  logic [ LNL_CHAINS-1:0] scan_out,
    output logic                   scan_enable,
    output logic [LNL_DOMAINS-1:0] domain_clk,
    output logic [LNL_TP_GROUPS-1:0] tp_enable
);

  logic                                 rst;
  lnl_stream_cfg_t                      stream_cfg;
  lnl_reader_status_t                   reader_status;
  logic                                 stream_error_valid;
  lnl_error_e                           stream_error_code;
  logic                                 decoder_starved;
  lnl_error_e                           session_error;

  // Responses go to the MISR only in this build
  logic               [LNL_OUTPUTS-1:0] chan_out;

  lnl_word_if #(
      .WIDTH(LNL_AXI_DATA_W),
      .LANES(1)
  ) words ();
  lnl_session_if session ();
  lnl_reg_if reg_bus ();

  lnl_reset_sync u_reset_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .rst  (rst)
  );

  lnl_apb_slave u_apb_slave (
      .clk    (clk),
      .rst    (rst),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .bus    (reg_bus)
  );

  lnl_axi_reader u_axi_reader (
      .clk            (clk),
      .rst            (rst),
      .session        (session),
      .session_error  (session_error),
      .cfg            (stream_cfg),
      .decoder_starved(decoder_starved),
      .arid           (arid),
      .araddr         (araddr),
      .arlen          (arlen),
      .arsize         (arsize),
      .arburst        (arburst),
      .arcache        (arcache),
      .arprot         (arprot),
      .arvalid        (arvalid),
      .arready        (arready),
      .rid            (rid),
      .rdata          (rdata),
      .rresp          (rresp),
      .rlast          (rlast),
      .rvalid         (rvalid),
      .rready         (rready),
      .words          (words),
      .error_valid    (stream_error_valid),
      .error_code     (stream_error_code),
      .status         (reader_status)
  );

  lnl_core #(
      .WORD_W    (LNL_AXI_DATA_W),
      .WORD_LANES(1),
      .INFIELD   (1'b1)
  ) u_core (
      .clk               (clk),
      .rst               (rst),
      .words             (words),
      .session           (session),
      .sync_hit          (1'b0),
      .start_pulse       (sm_start),
      .stream_cfg        (stream_cfg),
      .reader_status     (reader_status),
      .stream_error_valid(stream_error_valid),
      .stream_error_code (stream_error_code),
      .decoder_starved   (decoder_starved),
      .bus               (reg_bus),
      .irq               (irq),
      .busy              (sm_busy),
      .done              (sm_done),
      .pass              (sm_pass),
      .fail              (sm_fail),
      .error             (session_error),
      .cycles            (sm_cycles),
      .scan_in           (scan_in),
      .scan_out          (scan_out),
      .scan_enable       (scan_enable),
      .domain_clk        (domain_clk),
      .chan_out          (chan_out),
      .tp_enable         (tp_enable)
  );

  assign sm_error = session_error;

endmodule
