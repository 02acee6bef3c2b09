// Decoding against the canonical code of the active profile
module lnl_huffman_decoder_formal_chk
  import lnl_pkg::*;
(
    input lnl_dec_op_e                                             op,
    input logic                                                    go,
    input logic                                                    take,
    input logic                                                    invalid,
    input logic        [     LNL_INDEX_W-1:0]                      index,
    input logic                                                    fail_cluster_flag,
    input logic                                                    fail_block_flag,
    input logic        [  LNL_BLOCK_BITS-1:0]                      raw_block,
    input logic        [ LNL_WINDOW_VIEW-1:0]                      raw,
    input logic        [ LNL_WINDOW_VIEW-1:0]                      window_bits,
    input logic        [LNL_WINDOW_CNT_W-1:0]                      window_count,
    input logic        [   LNL_CONSUME_W-1:0]                      consume,
    input logic        [LNL_MAX_CODE_LEN-1:0][LNL_LEN_COUNT_W-1:0] len_count,
    input logic        [     LNL_INDEX_W-1:0]                      fail_cluster,
    input logic        [     LNL_INDEX_W-1:0]                      fail_block
);

  localparam int unsigned Lengths = LNL_MAX_CODE_LEN;
  localparam int unsigned CodeW = 18;
  localparam int unsigned KraftW = 24;

  // Canonical code of the active profile
  logic [ Lengths:1][CodeW-1:0] first;
  logic [ Lengths:1][CodeW-1:0] base;
  logic [ CodeW-1:0]            symbols;
  logic [KraftW-1:0]            kraft;
  logic                         profile_ok;

  always_comb begin
    logic [CodeW-1:0] code;
    code    = '0;
    symbols = '0;
    kraft   = '0;
    for (int l = 1; l <= Lengths; l++) begin
      first[l] = code;
      base[l]  = symbols;
      kraft    = kraft + (KraftW'(len_count[l-1]) << (Lengths - l));
      symbols  = symbols + CodeW'(len_count[l-1]);
      code     = (code + CodeW'(len_count[l-1])) << 1;
    end
  end

  assign profile_ok = (kraft <= (KraftW'(1) << Lengths)) && (symbols != '0)
      && (symbols <= CodeW'(LNL_CODES)) && (CodeW'(fail_cluster) < symbols)
      && (CodeW'(fail_block) < symbols);

  // Expected codeword: the shortest prefix inside its length's range
  logic [       Lengths-1:0] next_code;
  logic                      found;
  logic [LNL_CODE_LEN_W-1:0] code_len;
  logic [   LNL_INDEX_W-1:0] code_index;

  for (genvar i = 0; i < Lengths; i++) begin : g_next_code
    assign next_code[Lengths-1-i] = window_bits[i];
  end

  always_comb begin
    found      = 1'b0;
    code_len   = '0;
    code_index = '0;
    for (int l = 1; l <= Lengths; l++) begin
      logic [CodeW-1:0] prefix;
      prefix = CodeW'(next_code >> (Lengths - l));
      if (!found && (prefix >= first[l]) && (prefix < first[l] + CodeW'(len_count[l-1]))) begin
        found      = 1'b1;
        code_len   = LNL_CODE_LEN_W'(l);
        code_index = LNL_INDEX_W'(base[l] + prefix - first[l]);
      end
    end
  end

  // Expected take and consume
  logic                     op_code;
  logic                     raw_follows;
  logic [LNL_CONSUME_W-1:0] field_bits;
  logic                     field_ready;
  logic [LNL_CONSUME_W-1:0] expect_consume;

  assign op_code     = (op == LNL_DEC_CODE) || (op == LNL_DEC_BLOCK);
  assign raw_follows = (op == LNL_DEC_BLOCK) && found && (code_index == fail_block);

  always_comb begin
    field_bits  = '0;
    field_ready = 1'b0;
    if (op_code) begin
      field_bits  = LNL_CONSUME_W'(code_len) + (raw_follows ? LNL_CONSUME_W'(LNL_BLOCK_BITS) : '0);
      field_ready = found && (window_count >= LNL_WINDOW_CNT_W'(field_bits));
    end else if (op == LNL_DEC_RAW32) begin
      field_bits  = LNL_CONSUME_W'(32);
      field_ready = (window_count >= LNL_WINDOW_CNT_W'(32));
    end else if (op == LNL_DEC_RAW64) begin
      field_bits  = LNL_CONSUME_W'(64);
      field_ready = (window_count >= LNL_WINDOW_CNT_W'(64));
    end
  end

  assign expect_consume = (go && field_ready) ? field_bits : '0;

  // The decoder has no clock, so we check settled values with deferred
  // immediate assertions
  always_comb begin
    if (profile_ok) begin
      a_take : assert final (take == (go && field_ready));
      a_consume : assert final (consume == expect_consume);
      a_invalid : assert final (invalid == (op_code && !found));
      a_index : assert final (!(op_code && found) || (index == code_index));
      a_fail_cluster :
      assert final (fail_cluster_flag == (op_code && found && (code_index == fail_cluster)));
      a_fail_block : assert final (fail_block_flag == raw_follows);
      a_raw_block :
      assert final (!raw_follows || (raw_block == window_bits[code_len+:LNL_BLOCK_BITS]));
    end
    a_raw32 : assert final ((op != LNL_DEC_RAW32) || (raw == LNL_WINDOW_VIEW'(window_bits[31:0])));
    a_raw64 : assert final ((op != LNL_DEC_RAW64) || (raw == window_bits));
  end

endmodule

bind lnl_huffman_decoder lnl_huffman_decoder_formal_chk u_formal_chk (
    .op               (dec.op),
    .go               (dec.go),
    .take             (dec.take),
    .invalid          (dec.invalid),
    .index            (dec.index),
    .fail_cluster_flag(dec.fail_cluster),
    .fail_block_flag  (dec.fail_block),
    .raw_block        (dec.raw_block),
    .raw              (dec.raw),
    .window_bits      (window.bits),
    .window_count     (window.count),
    .consume          (window.consume),
    .len_count        (profile.active.len_count),
    .fail_cluster     (profile.active.fail_cluster),
    .fail_block       (profile.active.fail_block)
);
