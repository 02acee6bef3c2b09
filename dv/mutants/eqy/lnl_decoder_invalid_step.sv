// Huffman decoder at full size, with any window, request and profile: an
// invalid row is only ever reported for a step request that goes
module lnl_decoder_invalid_step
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
    input lnl_dec_table_t                        table_active
);

  lnl_window_if window ();
  lnl_dec_if dec ();
  lnl_profile_if profile ();

  assign window.bits          = window_bits;
  assign window.count         = window_count;
  assign dec.op               = op;
  assign dec.go               = go;
  assign dec.mode             = mode;
  assign dec.blocks_left      = blocks_left;
  assign dec.room             = room;
  assign profile.active       = active;
  assign profile.table_active = table_active;

  lnl_huffman_decoder u_decoder (
      .window (window.reader),
      .dec    (dec.decoder),
      .profile(profile.observer)
  );

  always_comb begin
    a_invalid_on_step : assert final (!dec.invalid || (go && (op == LNL_DEC_STEP)));
  end

endmodule
