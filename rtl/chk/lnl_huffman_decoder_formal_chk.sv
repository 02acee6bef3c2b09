// Codeword rows against the canonical code of the active profile
module lnl_huffman_decoder_formal_chk
  import lnl_pkg::*;
(
    input lnl_dec_op_e                                               op,
    input logic                                                      go,
    input lnl_dec_mode_e                                             mode,
    input logic          [ LNL_BLOCK_CNT_W-1:0]                      blocks_left,
    input logic                                                      room,
    input logic                                                      take,
    input logic          [   LNL_ROW_CODES-1:0]                      taken,
    input logic                                                      invalid,
    input logic                                                      complete,
    input logic                                                      fail_cluster_flag,
    input logic          [      LNL_LOG2_W-1:0]                      length_log2,
    input logic          [   LNL_ROW_CNT_W-1:0]                      blocks_taken,
    input logic          [   LNL_ROW_CODES-1:0][    LNL_INDEX_W-1:0] index,
    input logic          [   LNL_ROW_CODES-1:0]                      fail_block_flag,
    input logic          [   LNL_ROW_CODES-1:0][ LNL_BLOCK_BITS-1:0] raw_block,
    input logic          [ LNL_WINDOW_VIEW-1:0]                      raw,
    input logic          [ LNL_WINDOW_VIEW-1:0]                      window_bits,
    input logic          [LNL_WINDOW_CNT_W-1:0]                      window_count,
    input logic          [   LNL_CONSUME_W-1:0]                      consume,
    input logic          [   LNL_WINDOW_VIEW:0]                      consume_sel,
    input logic                                                      starved,
    input logic          [LNL_MAX_CODE_LEN-1:0][LNL_LEN_COUNT_W-1:0] len_count,
    input logic          [     LNL_INDEX_W-1:0]                      fail_cluster,
    input logic          [     LNL_INDEX_W-1:0]                      fail_block,
    input logic          [       LNL_CODES-1:0][     LNL_LOG2_W-1:0] log2_len
);

  localparam int unsigned Lengths = LNL_MAX_CODE_LEN;
  localparam int unsigned CodeW = 18;
  localparam int unsigned KraftW = 24;
  localparam int unsigned Slots = LNL_ROW_CODES;
  localparam int unsigned ViewBits = LNL_WINDOW_VIEW;
  localparam int unsigned PaddedBits = LNL_WINDOW_VIEW + Lengths + LNL_BLOCK_BITS;
  localparam int unsigned OffsetW = 8;

  // Canonical code of the active profile
  logic [ Lengths:1][CodeW-1:0] first;
  logic [ Lengths:1][CodeW-1:0] base;
  logic [ CodeW-1:0]            symbols;
  logic [KraftW-1:0]            kraft;
  logic                         profile_ok;
  logic                         request_ok;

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
  assign request_ok = (mode == LNL_MODE_LENGTH) || ((blocks_left != '0)
      && (blocks_left <= LNL_BLOCK_CNT_W'(LNL_BLOCKS_PER_CLUSTER)));

  // Reference row: slots one after another, each decoded by code ranges at
  // the offset where the previous one ended
  logic [   PaddedBits-1:0]                     padded;
  logic [      OffsetW-1:0]                     valid_bits;
  logic [        Slots-1:0]                     exp_taken;
  logic                                         exp_invalid;
  logic                                         exp_complete;
  logic                                         exp_fail_cluster;
  logic [   LNL_LOG2_W-1:0]                     exp_log2;
  logic                                         exp_group;
  logic [LNL_ROW_CNT_W-1:0]                     exp_blocks;
  logic [        Slots-1:0][   LNL_INDEX_W-1:0] exp_index;
  logic [        Slots-1:0]                     exp_fail_block;
  logic [        Slots-1:0][LNL_BLOCK_BITS-1:0] exp_raw_block;
  logic [      OffsetW-1:0]                     exp_end;

  assign padded = PaddedBits'(window_bits);
  assign valid_bits = (window_count >= OffsetW'(ViewBits)) ? OffsetW'(ViewBits) : window_count;

  always_comb begin
    lnl_dec_mode_e state;
    logic [LNL_BLOCK_CNT_W-1:0] blocks;
    logic [LNL_ROW_CNT_W-1:0] row_blocks;
    logic [OffsetW-1:0] offset;
    logic [OffsetW-1:0] code_end;
    logic stopped;
    logic completes;
    logic found;
    logic raw_follows;
    logic [OffsetW-1:0] code_len;
    logic [LNL_INDEX_W-1:0] code_index;
    logic [Lengths-1:0] next_code;
    logic [PaddedBits-1:0] shifted;

    exp_taken = '0;
    exp_invalid = 1'b0;
    exp_complete = 1'b0;
    exp_fail_cluster = 1'b0;
    exp_log2 = '0;
    exp_group = 1'b0;
    exp_blocks = '0;
    exp_index = '0;
    exp_fail_block = '0;
    exp_raw_block = '0;
    state = mode;
    blocks = blocks_left;
    row_blocks = '0;
    offset = '0;
    stopped = !(go && op == LNL_DEC_STEP);
    for (int k = 0; k < Slots; k++) begin
      completes = (state == LNL_MODE_LENGTH) || (state == LNL_MODE_BLOCK && blocks == 1);
      shifted   = padded >> offset;
      for (int i = 0; i < Lengths; i++) begin
        next_code[Lengths-1-i] = shifted[i];
      end
      found = 1'b0;
      code_len = '0;
      code_index = '0;
      for (int l = 1; l <= Lengths; l++) begin
        logic [CodeW-1:0] prefix;
        prefix = CodeW'(next_code >> (Lengths - l));
        if (!found && (prefix >= first[l]) && (prefix < first[l] + CodeW'(len_count[l-1]))) begin
          found = 1'b1;
          code_len = OffsetW'(l);
          code_index = LNL_INDEX_W'(base[l] + prefix - first[l]);
        end
      end
      raw_follows = (state == LNL_MODE_BLOCK) && (code_index == fail_block);
      code_end = offset + code_len + (raw_follows ? OffsetW'(LNL_BLOCK_BITS) : '0);
      if (!stopped) begin
        if (state == LNL_MODE_BLOCK && row_blocks == LNL_ROW_CNT_W'(LNL_ROW_BLOCKS)) begin
          stopped = 1'b1;
        end else if (completes && !room) begin
          stopped = 1'b1;
        end else if (!found) begin
          exp_invalid = 1'b1;
          stopped = 1'b1;
        end else if (code_end > valid_bits) begin
          stopped = 1'b1;
        end else begin
          exp_taken[k] = 1'b1;
          exp_index[k] = code_index;
          exp_fail_block[k] = raw_follows;
          exp_raw_block[k] = raw_follows ? LNL_BLOCK_BITS'(shifted >> code_len) : '0;
          offset = code_end;
          if (state == LNL_MODE_CELL) begin
            if (code_index == fail_cluster) begin
              exp_fail_cluster = 1'b1;
              state = LNL_MODE_BLOCK;
              blocks = blocks_left;
            end else begin
              state = LNL_MODE_LENGTH;
            end
          end else if (state == LNL_MODE_LENGTH) begin
            exp_complete = 1'b1;
            exp_group = 1'b1;
            exp_log2 = log2_len[code_index];
            stopped = 1'b1;
          end else begin
            exp_blocks = exp_blocks + 1'b1;
            blocks = blocks - 1'b1;
            row_blocks = row_blocks + 1'b1;
            if (blocks == '0) begin
              exp_complete = 1'b1;
              stopped = 1'b1;
            end
          end
        end
      end
    end
    exp_end = offset;
  end

  // Raw reads and starving
  logic                     step_go;
  logic                     raw_go;
  logic [LNL_CONSUME_W-1:0] raw_bits;
  logic                     raw_ready;
  logic                     exp_starved;

  assign step_go = go && (op == LNL_DEC_STEP);
  assign raw_go = go && ((op == LNL_DEC_RAW32) || (op == LNL_DEC_RAW64));
  assign raw_bits = (op == LNL_DEC_RAW64) ? LNL_CONSUME_W'(64) : LNL_CONSUME_W'(32);
  assign raw_ready = (window_count >= LNL_WINDOW_CNT_W'(raw_bits));
  assign exp_starved = (raw_go && !raw_ready) || (step_go && !exp_taken[0] && !exp_invalid
      && (room || !((mode == LNL_MODE_LENGTH) || (mode == LNL_MODE_BLOCK && blocks_left == 1))));

  // Bit account from the outputs alone: each taken slot holds the canonical
  // codeword of its index and then its raw block, the slots follow one another
  // from view bit 0, and the bits consumed are exactly the taken ones
  logic [  Slots-1:0][OffsetW-1:0] slot_start;
  logic [  Slots-1:0][OffsetW-1:0] slot_code_len;
  logic [  Slots-1:0]              slot_code_ok;
  logic [  Slots-1:0]              slot_block_ok;
  logic [  Slots-1:0]              slot_is_block;
  logic [  Slots-1:0]              slot_index_ok;
  logic [OffsetW-1:0]              taken_end;
  logic [OffsetW-1:0]              account;
  logic                            taken_prefix;

  always_comb begin
    logic [OffsetW-1:0] offset;
    logic [PaddedBits-1:0] shifted;
    logic [Lengths-1:0] view_code;
    logic [CodeW-1:0] codeword;
    offset = '0;
    taken_end = '0;
    taken_prefix = 1'b1;
    for (int k = 0; k < Slots; k++) begin
      slot_start[k] = offset;
      slot_code_len[k] = '0;
      codeword = '0;
      for (int l = 1; l <= Lengths; l++) begin
        if ((CodeW'(index[k]) >= base[l]) && (CodeW'(index[k]) < base[l] + CodeW'(len_count[l-1])))
            begin
          slot_code_len[k] = OffsetW'(l);
          codeword = first[l] + CodeW'(index[k]) - base[l];
        end
      end
      slot_index_ok[k] = (CodeW'(index[k]) < symbols);
      shifted = padded >> offset;
      for (int i = 0; i < Lengths; i++) begin
        view_code[Lengths-1-i] = shifted[i];
      end
      slot_code_ok[k] = (CodeW'(view_code >> (OffsetW'(Lengths) - slot_code_len[k])) == codeword);
      slot_block_ok[k] = (raw_block[k] == LNL_BLOCK_BITS'(shifted >> slot_code_len[k]));
      slot_is_block[k] = (mode == LNL_MODE_BLOCK) || ((mode == LNL_MODE_CELL) && (k > 0)
          && fail_cluster_flag);
      offset = offset + slot_code_len[k] + (fail_block_flag[k] ? OffsetW'(LNL_BLOCK_BITS) : '0);
      if (taken[k]) begin
        taken_end = offset;
      end
      if (k > 0 && taken[k] && !taken[k-1]) begin
        taken_prefix = 1'b0;
      end
    end
  end

  assign account = (step_go && take) ? taken_end : ((raw_go && take) ? OffsetW'(raw_bits) : '0);

  always_comb begin
    if (profile_ok && request_ok) begin
      a_account_consume : assert final (OffsetW'(consume) == account);
      a_account_prefix : assert final (taken_prefix);
      a_account_take : assert final (!step_go || (take == taken[0]));
      a_account_within : assert final (LNL_WINDOW_CNT_W'(consume) <= window_count);
      a_account_select : assert final (consume_sel == ((LNL_WINDOW_VIEW + 1)'(1) << consume));
    end
  end

  for (genvar k = 0; k < Slots; k++) begin : g_account
    always_comb begin
      if (profile_ok && request_ok && step_go && taken[k]) begin
        a_account_index : assert final (slot_index_ok[k]);
        a_account_code : assert final (slot_code_ok[k]);
        a_account_fail_block :
        assert final (fail_block_flag[k] == (slot_is_block[k] && (index[k] == fail_block)));
        a_account_block : assert final (!fail_block_flag[k] || slot_block_ok[k]);
      end
    end
  end

  // The decoder has no clock, so we check settled values with deferred
  // immediate assertions
  always_comb begin
    if (profile_ok && request_ok && step_go) begin
      a_taken : assert final (taken == exp_taken);
      a_invalid : assert final (invalid == exp_invalid);
      a_complete : assert final (complete == exp_complete);
      a_fail_cluster : assert final (fail_cluster_flag == exp_fail_cluster);
      a_blocks_taken : assert final (blocks_taken == exp_blocks);
      a_fail_block : assert final (fail_block_flag == exp_fail_block);
      a_consume : assert final (LNL_WINDOW_CNT_W'(consume) == exp_end);
      a_length_log2 : assert final (!exp_group || length_log2 == exp_log2);
      a_index_0 : assert final (!exp_taken[0] || index[0] == exp_index[0]);
      a_index_1 : assert final (!exp_taken[1] || index[1] == exp_index[1]);
      a_index_2 : assert final (!exp_taken[2] || index[2] == exp_index[2]);
      a_index_3 : assert final (!exp_taken[3] || index[3] == exp_index[3]);
      a_index_4 : assert final (!exp_taken[4] || index[4] == exp_index[4]);
      a_raw_block_0 : assert final (!exp_fail_block[0] || raw_block[0] == exp_raw_block[0]);
      a_raw_block_1 : assert final (!exp_fail_block[1] || raw_block[1] == exp_raw_block[1]);
      a_raw_block_2 : assert final (!exp_fail_block[2] || raw_block[2] == exp_raw_block[2]);
      a_raw_block_3 : assert final (!exp_fail_block[3] || raw_block[3] == exp_raw_block[3]);
      a_raw_block_4 : assert final (!exp_fail_block[4] || raw_block[4] == exp_raw_block[4]);
    end
    if (profile_ok && request_ok) begin
      a_starved : assert final (starved == exp_starved);
    end
    a_raw_take : assert final (!raw_go || take == raw_ready);
    a_raw_consume : assert final (!raw_go || consume == (raw_ready ? raw_bits : '0));
    a_raw32 : assert final ((op != LNL_DEC_RAW32) || (raw == LNL_WINDOW_VIEW'(window_bits[31:0])));
    a_raw64 : assert final ((op != LNL_DEC_RAW64) || (raw == window_bits));
    a_idle : assert final (go || (!take && consume == '0));
  end

endmodule

bind lnl_huffman_decoder lnl_huffman_decoder_formal_chk u_formal_chk (
    .op               (dec.op),
    .go               (dec.go),
    .mode             (dec.mode),
    .blocks_left      (dec.blocks_left),
    .room             (dec.room),
    .take             (dec.take),
    .taken            (dec.taken),
    .invalid          (dec.invalid),
    .complete         (dec.complete),
    .fail_cluster_flag(dec.fail_cluster),
    .length_log2      (dec.length_log2),
    .blocks_taken     (dec.blocks_taken),
    .index            (dec.index),
    .fail_block_flag  (dec.fail_block),
    .raw_block        (dec.raw_block),
    .raw              (dec.raw),
    .window_bits      (window.bits),
    .window_count     (window.count),
    .consume          (window.consume),
    .consume_sel      (window.consume_sel),
    .starved          (window.starved),
    .len_count        (profile.active.len_count),
    .fail_cluster     (profile.active.fail_cluster),
    .fail_block       (profile.active.fail_block),
    .log2_len         (profile.active.log2_len)
);
