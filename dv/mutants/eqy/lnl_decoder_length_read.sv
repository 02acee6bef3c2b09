// Huffman decoder at full size with its log2 length shown only for a row that
// completes a group, the one row for which the controller reads it, which
// m83.sby proves of lnl_decode_controller and lnl_command_former
module lnl_decoder_length_read
  import lnl_pkg::*;
(
    input logic           [ LNL_WINDOW_VIEW-1:0] window_bits,
    input logic           [LNL_WINDOW_CNT_W-1:0] window_count,
    input lnl_dec_op_e                           op,
    input logic                                  go,
    input lnl_dec_mode_e                         mode,
    input logic           [ LNL_BLOCK_CNT_W-1:0] blocks_left,
    input logic                                  room,
    input lnl_profile_t                          active,
    input lnl_dec_table_t                        table_active,

    output logic [  LNL_CONSUME_W-1:0]                     consume,
    output logic [  LNL_WINDOW_VIEW:0]                     consume_sel,
    output logic                                           starved,
    output logic                                           take,
    output logic [  LNL_ROW_CODES-1:0]                     taken,
    output logic                                           invalid,
    output logic                                           complete,
    output logic                                           fail_cluster,
    output logic [     LNL_LOG2_W-1:0]                     length_log2_read,
    output logic [  LNL_ROW_CNT_W-1:0]                     blocks_taken,
    output logic [  LNL_ROW_CODES-1:0][   LNL_INDEX_W-1:0] index,
    output logic [  LNL_ROW_CODES-1:0]                     fail_block,
    output logic [  LNL_ROW_CODES-1:0][LNL_BLOCK_BITS-1:0] raw_block,
    output logic [LNL_WINDOW_VIEW-1:0]                     raw
);

  lnl_window_if window ();
  lnl_dec_if dec ();
  lnl_profile_if profile ();
  logic group_row;

  assign window.bits          = window_bits;
  assign window.count         = window_count;
  assign dec.op               = op;
  assign dec.go               = go;
  assign dec.mode             = mode;
  assign dec.blocks_left      = blocks_left;
  assign dec.room             = room;
  assign profile.active       = active;
  assign profile.table_active = table_active;
  assign profile.swap_req     = 1'b0;
  assign profile.swap_ok      = 1'b0;
  assign profile.loop_source  = '0;
  assign profile.activated    = 1'b0;

  lnl_huffman_decoder u_decoder (
      .window (window.reader),
      .dec    (dec.decoder),
      .profile(profile.observer)
  );

  // The controller's row_group, from its request and the row's outcome
  assign group_row = go && (op == LNL_DEC_STEP) && dec.take && dec.complete &&
      !((mode == LNL_MODE_BLOCK) || ((mode == LNL_MODE_CELL) && dec.fail_cluster));

  assign consume = window.consume;
  assign consume_sel = window.consume_sel;
  assign starved = window.starved;
  assign take = dec.take;
  assign taken = dec.taken;
  assign invalid = dec.invalid;
  assign complete = dec.complete;
  assign fail_cluster = dec.fail_cluster;
  assign length_log2_read = group_row ? dec.length_log2 : '0;
  assign blocks_taken = dec.blocks_taken;
  assign index = dec.index;
  assign fail_block = dec.fail_block;
  assign raw_block = dec.raw_block;
  assign raw = dec.raw;

endmodule
