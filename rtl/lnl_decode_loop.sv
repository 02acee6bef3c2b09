// Pointer loop of the decoder: bit window, row decoder and decode controller,
// with our own copy of the active decode tables, log2 lengths and geometry.
// The copy is reloaded from the profile tables' reload source at a header swap
// or after an activate, so the very next codeword decodes with the new bank and
// no path leaves the loop and comes back. Everything here has flat ports, so the
// per-build wrappers can be laid out as one block.
module lnl_decode_loop
  import lnl_pkg::*;
#(
    parameter int unsigned WORD_W     = 16,
    parameter int unsigned WORD_LANES = 4,
    // Longest codeword taken; the layout runs the block with a shorter code
    parameter int unsigned CODE_BITS  = LNL_MAX_CODE_LEN
) (
    input logic clk,
    input logic rst,

    // Session and configuration
    input logic                  start,
    input logic                  stop,
    input logic [          15:0] lbist_patterns,
    input logic [LNL_CHAINS-1:0] static_mask,

    // Stream words
    input  logic [WORD_LANES*WORD_W-1:0] word_data,
    input  logic [   LNL_LANE_CNT_W-1:0] word_avail,
    output logic [   LNL_LANE_CNT_W-1:0] word_room,
    output logic                         starved,

    // Profile tables
    input  lnl_loop_profile_t profile_source,
    input  logic              profile_activated,
    input  logic              swap_ok,
    output logic              swap_req,

    // Toward the queues
    output lnl_stage_t                         stage,
    output logic                               rec_push,
    output lnl_record_t                        rec_data,
    output logic                               header_accept,
    output logic                               expect_push,
    output logic        [ LNL_EXPECT_BITS-1:0] expect_data,
    input  logic                               cmd_pop,
    input  logic                               rec_pop,
    input  logic                               expect_pop,
    output logic        [   LNL_CMD_CNT_W-1:0] cmd_count,
    output logic        [   LNL_REC_CNT_W-1:0] rec_count,
    output logic        [LNL_EXPECT_CNT_W-1:0] expect_count,

    // Registered decode error, into the session controller's stop
    output logic       error_valid,
    output lnl_error_e error_code
);

  lnl_session_if session ();
  lnl_word_if #(
      .WIDTH(WORD_W),
      .LANES(WORD_LANES)
  ) words ();
  lnl_window_if window ();
  lnl_dec_if dec ();
  lnl_profile_if prof ();

  // Session view, only what the loop reads
  assign session.phase = '0;
  assign session.armed = 1'b0;
  assign session.start = start;
  assign session.running = 1'b0;
  assign session.halt = 1'b0;
  assign session.stop = stop;
  assign session.ended = 1'b0;
  assign session.lbist_active = 1'b0;
  assign session.lbist_patterns = lbist_patterns;
  assign session.lbist_only = 1'b0;
  assign session.lbist_geometry = '0;

  // Stream words
  for (genvar n = 0; n < WORD_LANES; n++) begin : g_lane
    assign words.data[n] = word_data[n*WORD_W+:WORD_W];
  end

  assign words.avail = word_avail;
  assign word_room = words.room;
  assign starved = window.starved;

  // Active copy. The swap is formed here from our own request and the
  // registered ready flag, as the profile tables form theirs.
  lnl_loop_profile_t active;
  logic              reload;

  assign reload = (prof.swap_req && swap_ok) || profile_activated;

  always_ff @(posedge clk) begin
    if (rst) begin
      active <= '0;
    end else if (reload) begin
      active <= profile_source;
    end
  end

  always_comb begin
    prof.active = '0;
    prof.active.log2_len = active.log2_len;
    prof.active.geometry = active.geometry;
  end

  assign prof.table_active = active.codes;
  assign prof.swap_ok = swap_ok;
  assign prof.loop_source = '0;
  assign prof.activated = 1'b0;
  assign swap_req = prof.swap_req;

  // Window, row decoder and controller
  lnl_bit_window #(
      .WORD_W    (WORD_W),
      .WORD_LANES(WORD_LANES)
  ) u_bit_window (
      .clk    (clk),
      .rst    (rst),
      .session(session),
      .hold   (error_valid),
      .words  (words),
      .window (window)
  );

  lnl_huffman_decoder #(
      .CODE_BITS(CODE_BITS)
  ) u_huffman_decoder (
      .window (window),
      .dec    (dec),
      .profile(prof)
  );

  lnl_decode_controller u_decode_controller (
      .clk          (clk),
      .rst          (rst),
      .session      (session),
      .static_mask  (static_mask),
      .dec          (dec),
      .prof         (prof),
      .stage        (stage),
      .rec_push     (rec_push),
      .rec_data     (rec_data),
      .header_accept(header_accept),
      .expect_push  (expect_push),
      .expect_data  (expect_data),
      .cmd_pop      (cmd_pop),
      .rec_pop      (rec_pop),
      .expect_pop   (expect_pop),
      .cmd_count    (cmd_count),
      .rec_count    (rec_count),
      .expect_count (expect_count),
      .error_valid  (error_valid),
      .error_code   (error_code)
  );

endmodule
