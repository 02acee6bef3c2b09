// Row decoder checker, bound into the pointer loop for its clock and reset
bind lnl_decode_loop lnl_huffman_decoder_chk #(
    .CODE_BITS(CODE_BITS)
) u_huffman_decoder_chk (
    .clk           (clk),
    .rst           (rst),
    .op            (dec.op),
    .go            (dec.go),
    .mode          (dec.mode),
    .room          (dec.room),
    .take          (dec.take),
    .taken         (dec.taken),
    .invalid       (dec.invalid),
    .complete      (dec.complete),
    .fail_cluster  (dec.fail_cluster),
    .blocks_taken  (dec.blocks_taken),
    .fail_block    (dec.fail_block),
    .count         (window.count),
    .consume       (window.consume),
    .consume_sel   (window.consume_sel),
    .starved       (window.starved),
    .slot_block    (u_huffman_decoder.slot_block),
    .slot_completes(u_huffman_decoder.slot_completes),
    .slot_reached  (u_huffman_decoder.slot_reached),
    .slot_allowed  (u_huffman_decoder.slot_allowed),
    .slot_exists   (u_huffman_decoder.slot_exists),
    .slot_valid    (u_huffman_decoder.slot_valid),
    .slot_invalid  (u_huffman_decoder.slot_invalid),
    .slot_at       (u_huffman_decoder.slot_at),
    .length_match  (u_huffman_decoder.length_match),
    .block_raw     (u_huffman_decoder.block_raw)
);
