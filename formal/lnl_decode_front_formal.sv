// Decoder, decode controller and command former on one fixed profile and a
// free window, as the decode-chain and decode-account proofs drive them
module lnl_decode_front_formal
  import lnl_pkg::*;
#(
    parameter int unsigned MAX_LENGTH = 4,
    parameter int unsigned CODE_BITS  = LNL_MAX_CODE_LEN
) (
    input  logic                                                      clk,
    input  logic                                                      rst,
    input  logic          [ LNL_WINDOW_VIEW-1:0]                      window_bits,
    input  logic          [LNL_WINDOW_CNT_W-1:0]                      window_count,
    input  logic          [LNL_MAX_CODE_LEN-1:0][LNL_LEN_COUNT_W-1:0] len_count_in,
    input  logic          [     LNL_INDEX_W-1:0]                      fail_cluster_in,
    input  logic          [     LNL_INDEX_W-1:0]                      fail_block_in,
    input  logic          [       LNL_CODES-1:0][     LNL_LOG2_W-1:0] log2_len_in,
    input  lnl_cell_t     [       LNL_CODES-1:0]                      cells_in,
    // Holds default to off, so a harness without them sees a release 1.3 profile
    input  logic          [       LNL_CODES-1:0]                      hold_cells_in = '0,
    input  logic          [     LNL_INDEX_W-1:0]                      hold_block_in = '0,
    input  logic                                                      hold_block_enable_in = 1'b0,
    input  logic          [       LNL_CODES-1:0][ LNL_BLOCK_BITS-1:0] dict_in,
    input  lnl_geometry_t                                             geometry_in,
    input  logic          [      LNL_CHAINS-1:0]                      static_mask,
    input  logic                                                      cmd_pop,
    input  logic                                                      rec_pop,
    input  logic                                                      expect_pop,
           lnl_session_if                                             session,
           lnl_dec_if                                                 dec,
           lnl_profile_if                                             prof,
    output logic                                                      started,
    output logic                                                      error_valid,
    output logic                                                      cmd_push,
    output lnl_cmd_t                                                  cmd_data,
    output logic                                                      literal_push,
    output logic          [LNL_CLUSTER_BITS-1:0]                      literal_data,
    output logic                                                      rec_push,
    output lnl_record_t                                               rec_data,
    output logic                                                      header_accept,
    output logic                                                      expect_push,
    output logic          [ LNL_EXPECT_BITS-1:0]                      expect_data,
    output logic          [   LNL_CMD_CNT_W-1:0]                      cmd_count,
    output logic          [   LNL_REC_CNT_W-1:0]                      rec_count,
    output logic          [LNL_EXPECT_CNT_W-1:0]                      expect_count
);

  lnl_window_if window ();

  // One fixed profile, without swaps, taken during reset
  logic          [LNL_MAX_CODE_LEN-1:0][LNL_LEN_COUNT_W-1:0] len_count;
  logic          [     LNL_INDEX_W-1:0]                      fail_cluster;
  logic          [     LNL_INDEX_W-1:0]                      fail_block;
  logic          [       LNL_CODES-1:0][     LNL_LOG2_W-1:0] log2_len;
  lnl_cell_t     [       LNL_CODES-1:0]                      cells;
  logic          [       LNL_CODES-1:0]                      hold_cells;
  logic          [     LNL_INDEX_W-1:0]                      hold_block;
  logic                                                      hold_block_enable;
  logic          [       LNL_CODES-1:0][ LNL_BLOCK_BITS-1:0] dict;
  lnl_geometry_t                                             geometry;

  always_ff @(posedge clk) begin
    if (rst) begin
      len_count         <= len_count_in;
      fail_cluster      <= fail_cluster_in;
      fail_block        <= fail_block_in;
      log2_len          <= log2_len_in;
      cells             <= cells_in;
      hold_cells        <= hold_cells_in;
      hold_block        <= hold_block_in;
      hold_block_enable <= hold_block_enable_in;
      dict              <= dict_in;
      geometry          <= geometry_in;
    end
  end

  // Reset, then a session start, then the session until an error stops it
  logic       reset_seen = 1'b0;
  logic       start;
  logic       stopped;
  logic       running;
  lnl_error_e error_code;

  always_ff @(posedge clk) begin
    reset_seen <= 1'b1;
  end

  assign started = reset_seen;

  always_ff @(posedge clk) begin
    if (rst) begin
      start   <= 1'b1;
      running <= 1'b0;
      stopped <= 1'b0;
    end else begin
      start   <= 1'b0;
      running <= 1'b1;
      stopped <= stopped || error_valid;
    end
  end

  assign session.phase          = '0;
  assign session.armed          = 1'b0;
  assign session.start          = start && !rst;
  assign session.running        = running;
  assign session.stop           = stopped;
  assign session.ended          = stopped;
  assign session.lbist_active   = 1'b0;
  assign session.lbist_patterns = '0;
  assign session.lbist_only     = 1'b0;
  assign session.lbist_geometry = geometry;

  assign window.bits            = window_bits;
  assign window.count           = window_count;
  assign prof.swap_ok           = 1'b0;

  always_comb begin
    prof.active = '0;
    prof.active.len_count = len_count;
    for (int i = 0; i < LNL_CODES; i++) begin
      prof.active.cells[i] = {hold_cells[i], cells[i]};
    end
    prof.active.fail_cluster = fail_cluster;
    prof.active.log2_len = log2_len;
    prof.active.dict = dict;
    prof.active.fail_block = fail_block;
    prof.active.hold_block = hold_block;
    prof.active.hold_block_enable = hold_block_enable;
    prof.active.geometry = geometry;
  end

  lnl_decode_tables_formal #(
      .MAX_LENGTH(MAX_LENGTH)
  ) u_tables (
      .len_count   (len_count),
      .fail_cluster(fail_cluster),
      .fail_block  (fail_block),
      .tables      (prof.table_active)
  );

  lnl_huffman_decoder #(
      .CODE_BITS(CODE_BITS)
  ) u_decoder (
      .window (window.reader),
      .dec    (dec.decoder),
      .profile(prof.observer)
  );

  // Controller and command formation, connected as in the core
  lnl_stage_t stage;

  lnl_decode_controller u_controller (
      .clk          (clk),
      .rst          (rst),
      .session      (session.unit),
      .static_mask  (static_mask),
      .dec          (dec.controller),
      .prof         (prof.user),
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

  lnl_command_former u_former (
      .clk         (clk),
      .rst         (rst),
      .stage       (stage),
      .prof        (prof.observer),
      .cmd_push    (cmd_push),
      .cmd_data    (cmd_data),
      .literal_push(literal_push),
      .literal_data(literal_data)
  );

  // Reset first, short patterns and a window padded with zeros
  always_comb begin
    if (!reset_seen) begin
      assume (rst);
    end
    for (int i = 0; i < LNL_CODES; i++) begin
      assume (log2_len[i] <= LNL_LOG2_W'(LNL_LOG2_LEN_MAX));
    end
    assume ((geometry.chain_count != '0)
        && (geometry.chain_count <= LNL_CHAIN_COUNT_W'(LNL_CHAINS)));
    assume ((geometry.chain_length != '0) && (geometry.chain_length <= LNL_CHAIN_LEN_W'(2)));
    assume (!hold_block_enable || (hold_block != fail_block));
    assume (window_count <= LNL_WINDOW_CNT_W'(LNL_WINDOW_BITS));
    assume ((window_count >= LNL_WINDOW_CNT_W'(LNL_WINDOW_VIEW))
        || ((window_bits >> window_count) == '0));
  end

endmodule
