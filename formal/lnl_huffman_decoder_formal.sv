// Decoding of lnl_huffman_decoder against the canonical code
module lnl_huffman_decoder_formal
  import lnl_pkg::*;
#(
    parameter int unsigned MAX_LENGTH = LNL_MAX_CODE_LEN
) (
    input logic                                                    clk,
    input logic        [ LNL_WINDOW_VIEW-1:0]                      window_bits,
    input logic        [LNL_WINDOW_CNT_W-1:0]                      window_count,
    input lnl_dec_op_e                                             op,
    input logic                                                    go,
    input logic        [LNL_MAX_CODE_LEN-1:0][LNL_LEN_COUNT_W-1:0] len_count,
    input logic        [     LNL_INDEX_W-1:0]                      fail_cluster,
    input logic        [     LNL_INDEX_W-1:0]                      fail_block
);

  localparam int unsigned Lengths = LNL_MAX_CODE_LEN;
  localparam int unsigned CodeW = 18;
  localparam int unsigned KraftW = 24;

  lnl_window_if window ();
  lnl_dec_if dec ();
  lnl_profile_if profile ();

  assign window.bits     = window_bits;
  assign window.count    = window_count;
  assign dec.op          = op;
  assign dec.go          = go;
  assign profile.active  = '0;
  assign profile.swap_ok = 1'b0;

  lnl_huffman_decoder u_dut (
      .window (window.reader),
      .dec    (dec.decoder),
      .profile(profile.observer)
  );

  // Canonical code: first codeword and first index of every length
  logic           [ Lengths:1][CodeW-1:0] first;
  logic           [ Lengths:1][CodeW-1:0] base;
  logic           [ CodeW-1:0]            symbols;
  logic           [KraftW-1:0]            kraft;
  lnl_dec_table_t                         tables;

  always_comb begin
    logic [CodeW-1:0] code;
    code    = '0;
    symbols = '0;
    kraft   = '0;
    tables  = '0;
    for (int l = 1; l <= Lengths; l++) begin
      first[l] = code;
      base[l] = symbols;
      tables.limit[l-1] = LNL_LIMIT_W'((code + CodeW'(len_count[l-1])) << (Lengths - l));
      tables.delta[l-1] = LNL_INDEX_W'(symbols - code);
      if ((CodeW'(fail_cluster) >= symbols)
          && (CodeW'(fail_cluster) < symbols + CodeW'(len_count[l-1]))) begin
        tables.fail_cluster_code =
            Lengths'((code + CodeW'(fail_cluster) - symbols) << (Lengths - l));
        tables.fail_cluster_mask = ~({Lengths{1'b1}} >> l);
        tables.fail_cluster_len = LNL_CODE_LEN_W'(l);
      end
      if ((CodeW'(fail_block) >= symbols)
          && (CodeW'(fail_block) < symbols + CodeW'(len_count[l-1]))) begin
        tables.fail_block_code = Lengths'((code + CodeW'(fail_block) - symbols) << (Lengths - l));
        tables.fail_block_mask = ~({Lengths{1'b1}} >> l);
        tables.fail_block_len  = LNL_CODE_LEN_W'(l);
      end
      kraft   = kraft + (KraftW'(len_count[l-1]) << (Lengths - l));
      symbols = symbols + CodeW'(len_count[l-1]);
      code    = (code + CodeW'(len_count[l-1])) << 1;
    end
  end

  assign profile.table_active = tables;

  // A profile that commit accepts, and a window padded with zeros
  always_comb begin
    assume (kraft <= (KraftW'(1) << Lengths));
    assume ((symbols != '0) && (symbols <= CodeW'(LNL_CODES)));
    for (int l = MAX_LENGTH + 1; l <= Lengths; l++) begin
      assume (len_count[l-1] == '0);
    end
    assume (CodeW'(fail_cluster) < symbols);
    assume (CodeW'(fail_block) < symbols);
    assume (window_count <= LNL_WINDOW_CNT_W'(LNL_WINDOW_BITS));
    assume ((window_count >= LNL_WINDOW_CNT_W'(LNL_WINDOW_VIEW))
        || ((window_bits >> window_count) == '0));
  end

  // Expected codeword: the shortest prefix inside its length's range. We use
  // first-code ranges here, not the limits the decoder compares with.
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

  always_comb begin
    a_take : assert (dec.take == (go && field_ready));
    a_consume : assert (window.consume == expect_consume);
    a_invalid : assert (dec.invalid == (op_code && !found));
    a_index : assert (!(op_code && found) || (dec.index == code_index));
    a_fail_cluster :
    assert (dec.fail_cluster == (op_code && found && (code_index == fail_cluster)));
    a_fail_block : assert (dec.fail_block == raw_follows);
    a_raw_block : assert (!raw_follows || (dec.raw_block == window_bits[code_len+:LNL_BLOCK_BITS]));
    a_raw32 : assert ((op != LNL_DEC_RAW32) || (dec.raw == LNL_WINDOW_VIEW'(window_bits[31:0])));
    a_raw64 : assert ((op != LNL_DEC_RAW64) || (dec.raw == window_bits));
  end

endmodule
