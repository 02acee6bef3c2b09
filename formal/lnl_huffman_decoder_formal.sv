// Codeword rows of lnl_huffman_decoder against the reference row in its
// formal checker, for any request, window and accepted profile
module lnl_huffman_decoder_formal
  import lnl_pkg::*;
#(
    parameter int unsigned MAX_LENGTH = LNL_MAX_CODE_LEN
) (
    input logic                                                      clk,
    input logic          [ LNL_WINDOW_VIEW-1:0]                      window_bits,
    input logic          [LNL_WINDOW_CNT_W-1:0]                      window_count,
    input lnl_dec_op_e                                               op,
    input logic                                                      go,
    input lnl_dec_mode_e                                             mode,
    input logic          [ LNL_BLOCK_CNT_W-1:0]                      blocks_left,
    input logic                                                      room,
    input logic          [LNL_MAX_CODE_LEN-1:0][LNL_LEN_COUNT_W-1:0] len_count,
    input logic          [     LNL_INDEX_W-1:0]                      fail_cluster,
    input logic          [     LNL_INDEX_W-1:0]                      fail_block,
    input logic          [       LNL_CODES-1:0][     LNL_LOG2_W-1:0] log2_len
);

  localparam int unsigned Lengths = LNL_MAX_CODE_LEN;
  localparam int unsigned CodeW = 18;
  localparam int unsigned KraftW = 24;

  lnl_window_if window ();
  lnl_dec_if dec ();
  lnl_profile_if profile ();

  assign window.bits = window_bits;
  assign window.count = window_count;
  assign dec.op = op;
  assign dec.go = go;
  assign dec.mode = mode;
  assign dec.blocks_left = blocks_left;
  assign dec.room = room;
  assign profile.swap_ok = 1'b0;

  always_comb begin
    profile.active = '0;
    profile.active.len_count = len_count;
    profile.active.fail_cluster = fail_cluster;
    profile.active.fail_block = fail_block;
    profile.active.log2_len = log2_len;
  end

  lnl_huffman_decoder #(
      .CODE_BITS(MAX_LENGTH)
  ) u_dut (
      .window (window.reader),
      .dec    (dec.decoder),
      .profile(profile.observer)
  );

  // Decode tables as a commit derives them
  logic           [ CodeW-1:0] symbols;
  logic           [KraftW-1:0] kraft;
  lnl_dec_table_t              tables;

  always_comb begin
    logic [CodeW-1:0] code;
    code    = '0;
    symbols = '0;
    kraft   = '0;
    tables  = '0;
    for (int l = 1; l <= Lengths; l++) begin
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

  // An accepted profile, a legal request and a window padded with zeros
  always_comb begin
    assume (kraft <= (KraftW'(1) << Lengths));
    assume ((symbols != '0) && (symbols <= CodeW'(LNL_CODES)));
    for (int l = MAX_LENGTH + 1; l <= Lengths; l++) begin
      assume (len_count[l-1] == '0);
    end
    assume (CodeW'(fail_cluster) < symbols);
    assume (CodeW'(fail_block) < symbols);
    assume (mode != 2'd3);
    assume (blocks_left != '0 && blocks_left <= LNL_BLOCK_CNT_W'(LNL_BLOCKS_PER_CLUSTER));
    assume (window_count <= LNL_WINDOW_CNT_W'(LNL_WINDOW_BITS));
    assume ((window_count >= LNL_WINDOW_CNT_W'(LNL_WINDOW_VIEW))
        || ((window_bits >> window_count) == '0));
  end

endmodule
