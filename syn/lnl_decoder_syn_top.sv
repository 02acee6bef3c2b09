// Bit window and Huffman decoder alone, with every input and output registered
// so that the decoder loop and its side paths are timed as in the core
module lnl_decoder_syn_top
  import lnl_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic                                                      start_in,
    input logic           [LNL_WORD_LANES_MAX-1:0][LNL_CHANNELS-1:0] word_data_in,
    input logic           [    LNL_LANE_CNT_W-1:0]                   word_avail_in,
    input lnl_dec_op_e                                               op_in,
    input logic                                                      go_in,
    input lnl_dec_mode_e                                             mode_in,
    input logic           [   LNL_BLOCK_CNT_W-1:0]                   blocks_left_in,
    input logic                                                      room_in,
    input lnl_profile_t                                              profile_in,
    input lnl_dec_table_t                                            table_in,

    output logic [ LNL_LANE_CNT_W-1:0]                     word_room_out,
    output logic                                           take_out,
    output logic [  LNL_ROW_CODES-1:0]                     taken_out,
    output logic                                           invalid_out,
    output logic                                           complete_out,
    output logic                                           fail_cluster_out,
    output logic [     LNL_LOG2_W-1:0]                     length_log2_out,
    output logic [  LNL_ROW_CNT_W-1:0]                     blocks_taken_out,
    output logic [  LNL_ROW_CODES-1:0][   LNL_INDEX_W-1:0] index_out,
    output logic [  LNL_ROW_CODES-1:0]                     fail_block_out,
    output logic [  LNL_ROW_CODES-1:0][LNL_BLOCK_BITS-1:0] raw_block_out,
    output logic [LNL_WINDOW_VIEW-1:0]                     raw_out,
    output logic                                           starved_out
);

  lnl_session_if session ();
  lnl_word_if #(
      .WIDTH(LNL_CHANNELS),
      .LANES(LNL_WORD_LANES_MAX)
  ) words ();
  lnl_window_if window ();
  lnl_dec_if dec ();
  lnl_profile_if profile ();

  // Input registers
  always_ff @(posedge clk) begin
    if (rst) begin
      session.start        <= 1'b0;
      words.data           <= '0;
      words.avail          <= '0;
      dec.op               <= LNL_DEC_NONE;
      dec.go               <= 1'b0;
      dec.mode             <= LNL_MODE_CELL;
      dec.blocks_left      <= '0;
      dec.room             <= 1'b0;
      profile.active       <= '0;
      profile.table_active <= '0;
    end else begin
      session.start        <= start_in;
      words.data           <= word_data_in;
      words.avail          <= word_avail_in;
      dec.op               <= op_in;
      dec.go               <= go_in;
      dec.mode             <= mode_in;
      dec.blocks_left      <= blocks_left_in;
      dec.room             <= room_in;
      profile.active       <= profile_in;
      profile.table_active <= table_in;
    end
  end

  assign session.phase = '0;
  assign session.armed = 1'b0;
  assign session.running = 1'b1;
  assign session.stop = 1'b0;
  assign session.ended = 1'b0;
  assign session.lbist_active = 1'b0;
  assign session.lbist_patterns = '0;
  assign session.lbist_only = 1'b0;
  assign session.lbist_geometry = '0;
  assign profile.swap_req = 1'b0;

  lnl_bit_window #(
      .WORD_W    (LNL_CHANNELS),
      .WORD_LANES(LNL_WORD_LANES_MAX)
  ) u_bit_window (
      .clk    (clk),
      .rst    (rst),
      .session(session),
      .words  (words),
      .window (window)
  );

  lnl_huffman_decoder u_huffman_decoder (
      .window (window),
      .dec    (dec),
      .profile(profile)
  );

  // Output registers
  always_ff @(posedge clk) begin
    if (rst) begin
      word_room_out    <= '0;
      take_out         <= 1'b0;
      taken_out        <= '0;
      invalid_out      <= 1'b0;
      complete_out     <= 1'b0;
      fail_cluster_out <= 1'b0;
      length_log2_out  <= '0;
      blocks_taken_out <= '0;
      index_out        <= '0;
      fail_block_out   <= '0;
      raw_block_out    <= '0;
      raw_out          <= '0;
      starved_out      <= 1'b0;
    end else begin
      word_room_out    <= words.room;
      take_out         <= dec.take;
      taken_out        <= dec.taken;
      invalid_out      <= dec.invalid;
      complete_out     <= dec.complete;
      fail_cluster_out <= dec.fail_cluster;
      length_log2_out  <= dec.length_log2;
      blocks_taken_out <= dec.blocks_taken;
      index_out        <= dec.index;
      fail_block_out   <= dec.fail_block;
      raw_block_out    <= dec.raw_block;
      raw_out          <= dec.raw;
      starved_out      <= window.starved;
    end
  end

endmodule
