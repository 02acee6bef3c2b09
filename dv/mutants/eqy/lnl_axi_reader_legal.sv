// AXI reader with a burst length the register file accepts (1 to LNL_BURST_MAX)
module lnl_axi_reader_legal
  import lnl_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst,
    input  logic               [   LNL_PHASE_W-1:0] phase,
    input  logic                                    armed,
    input  logic                                    start,
    input  logic                                    running,
    input  logic                                    stop,
    input  logic                                    ended,
    input  logic                                    lbist_active,
    input  logic               [              15:0] lbist_patterns,
    input  logic                                    lbist_only,
    input  lnl_geometry_t                           lbist_geometry,
    input  lnl_error_e                              session_error,
    input  lnl_stream_cfg_t                         cfg_in,
    input  logic                                    decoder_starved,
    output logic               [  LNL_AXI_ID_W-1:0] arid,
    output logic               [LNL_AXI_ADDR_W-1:0] araddr,
    output logic               [ LNL_AXI_LEN_W-1:0] arlen,
    output logic               [               2:0] arsize,
    output logic               [               1:0] arburst,
    output logic               [               3:0] arcache,
    output logic               [               2:0] arprot,
    output logic                                    arvalid,
    input  logic                                    arready,
    input  logic               [  LNL_AXI_ID_W-1:0] rid,
    input  logic               [LNL_AXI_DATA_W-1:0] rdata,
    input  logic               [               1:0] rresp,
    input  logic                                    rlast,
    input  logic                                    rvalid,
    output logic                                    rready,
    output logic               [LNL_AXI_DATA_W-1:0] word_data,
    output logic               [LNL_LANE_CNT_W-1:0] word_avail,
    input  logic               [LNL_LANE_CNT_W-1:0] word_room,
    output logic                                    error_valid,
    output lnl_error_e                              error_code,
    output lnl_reader_status_t                      status
);

  localparam int unsigned BURST_W = $clog2(LNL_BURST_MAX);

  lnl_session_if session ();
  lnl_word_if #(
      .WIDTH(LNL_AXI_DATA_W),
      .LANES(1)
  ) words ();
  lnl_stream_cfg_t cfg;

  assign session.phase          = phase;
  assign session.armed          = armed;
  assign session.start          = start;
  assign session.running        = running;
  assign session.stop           = stop;
  assign session.ended          = ended;
  assign session.lbist_active   = lbist_active;
  assign session.lbist_patterns = lbist_patterns;
  assign session.lbist_only     = lbist_only;
  assign session.lbist_geometry = lbist_geometry;

  // Legal burst length
  always_comb begin
    cfg           = cfg_in;
    cfg.burst_len = 6'(cfg_in.burst_len[BURST_W-1:0]) + 6'd1;
  end

  assign word_data  = words.data[0];
  assign word_avail = words.avail;
  assign words.room = word_room;

  lnl_axi_reader u_reader (
      .clk            (clk),
      .rst            (rst),
      .session        (session),
      .session_error  (session_error),
      .cfg            (cfg),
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
      .error_valid    (error_valid),
      .error_code     (error_code),
      .status         (status)
  );

endmodule
