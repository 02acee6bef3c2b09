// Bound checker of the Huffman decoder
module lnl_huffman_decoder_chk
  import lnl_pkg::*;
(
    input lnl_dec_op_e                        op,
    input logic                               go,
    input logic                               take,
    input logic                               invalid,
    input logic                               fail_block,
    input logic        [LNL_WINDOW_CNT_W-1:0] count,
    input logic        [   LNL_CONSUME_W-1:0] consume,
    input logic        [  LNL_CODE_LEN_W-1:0] code_len,
    input logic        [LNL_MAX_CODE_LEN-1:0] length_hit
);

  // The decoder has no clock, so we check it with deferred immediate
  // assertions that look at settled values only.
  always_comb begin
    op_legal :
    assert final (op inside {LNL_DEC_NONE, LNL_DEC_CODE, LNL_DEC_BLOCK,
                                        LNL_DEC_RAW32, LNL_DEC_RAW64});
    take_needs_go : assert final (!take || go);
    take_consumes : assert final (take == (consume != '0));
    take_has_bits : assert final (LNL_WINDOW_CNT_W'(consume) <= count);
    codeword_has_bits :
    assert final (!take || !(op inside {LNL_DEC_CODE, LNL_DEC_BLOCK}) ||
                                      LNL_WINDOW_CNT_W'(code_len) <= count);
    take_or_invalid : assert final (!(take && invalid));
    fail_block_op : assert final (!fail_block || op == LNL_DEC_BLOCK);
    shortest_one_hot : assert final ($onehot0(length_hit));
    raw_amount : assert final (!take || op != LNL_DEC_RAW32 || consume == LNL_CONSUME_W'(32));
    raw64_amount : assert final (!take || op != LNL_DEC_RAW64 || consume == LNL_CONSUME_W'(64));
  end

endmodule

bind lnl_huffman_decoder lnl_huffman_decoder_chk u_chk (
    .op        (dec.op),
    .go        (dec.go),
    .take      (dec.take),
    .invalid   (dec.invalid),
    .fail_block(dec.fail_block),
    .count     (window.count),
    .consume   (window.consume),
    .code_len  (code_len),
    .length_hit(length_hit)
);
