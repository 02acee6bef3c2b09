// Codewords and raw fields of the decoder against the command, literal,
// record and expect entries the decode controller pushes into its queues
module lnl_decode_account_formal_chk
  import lnl_pkg::*;
(
    input logic                                                       clk,
    input logic                                                       rst,
    input logic                                                       clear,
    input lnl_dec_op_e                                                op,
    input logic                                                       go,
    input lnl_dec_mode_e                                              mode,
    input logic            [ LNL_BLOCK_CNT_W-1:0]                     blocks_left,
    input logic                                                       take,
    input logic            [   LNL_ROW_CODES-1:0]                     taken,
    input logic                                                       complete,
    input logic                                                       fail_cluster,
    input logic            [      LNL_LOG2_W-1:0]                     length_log2,
    input logic            [   LNL_ROW_CODES-1:0][   LNL_INDEX_W-1:0] index,
    input logic            [   LNL_ROW_CODES-1:0]                     fail_block,
    input logic            [   LNL_ROW_CODES-1:0][LNL_BLOCK_BITS-1:0] raw_block,
    input logic            [ LNL_WINDOW_VIEW-1:0]                     raw,
    input lnl_cell_entry_t [       LNL_CODES-1:0]                     cells,
    input logic            [       LNL_CODES-1:0][LNL_BLOCK_BITS-1:0] dict,
    input logic            [     LNL_INDEX_W-1:0]                     hold_block,
    input logic                                                       hold_block_enable,
    input logic                                                       cmd_push,
    input lnl_cmd_t                                                   cmd_data,
    input logic                                                       literal_push,
    input logic            [LNL_CLUSTER_BITS-1:0]                     literal_data,
    input logic                                                       rec_push,
    input lnl_record_t                                                rec_data,
    input logic                                                       expect_push,
    input logic            [ LNL_EXPECT_BITS-1:0]                     expect_data,
    input logic                                                       error_held
);

  localparam int unsigned Slots = LNL_ROW_CODES;
  localparam int unsigned Blocks = LNL_BLOCKS_PER_CLUSTER;
  localparam int unsigned BlockBits = LNL_BLOCK_BITS;
  localparam int unsigned ViewBits = LNL_WINDOW_VIEW;
  localparam int unsigned MaskReads = LNL_MASK_READS;

  // What the decoder hands over this cycle
  logic        step_take;
  logic        raw32_take;
  logic        raw64_take;
  logic        failed_row;
  logic        row_group;
  logic        row_literal;
  logic        header_take;
  lnl_header_t header;

  assign step_take = go && take && (op == LNL_DEC_STEP);
  assign raw32_take = go && take && (op == LNL_DEC_RAW32);
  assign raw64_take = go && take && (op == LNL_DEC_RAW64);
  assign failed_row = (mode == LNL_MODE_BLOCK) || ((mode == LNL_MODE_CELL) && fail_cluster);
  assign row_group = step_take && complete && !failed_row;
  assign row_literal = step_take && complete && failed_row;
  assign header_take = raw32_take && !expect_push;
  assign header = lnl_header_t'(raw[LNL_HEADER_BITS-1:0]);

  // Cell codeword of the group in progress
  logic [LNL_INDEX_W-1:0] cell_index;
  logic [LNL_INDEX_W-1:0] group_index;

  assign group_index = (mode == LNL_MODE_LENGTH) ? cell_index : index[0];

  always_ff @(posedge clk) begin
    if (step_take && (mode == LNL_MODE_CELL) && !fail_cluster) begin
      cell_index <= index[0];
    end
  end

  // Literal bytes at their block positions, from the fail-cluster codeword on
  logic [LNL_BLOCK_CNT_W-1:0]                blocks_seen;
  logic [LNL_BLOCK_CNT_W-1:0]                blocks_owed;
  logic [         Blocks-1:0][BlockBits-1:0] bytes;
  logic [LNL_BLOCK_CNT_W-1:0]                blocks_next;
  logic [LNL_BLOCK_CNT_W-1:0]                owed_next;
  logic [         Blocks-1:0][BlockBits-1:0] bytes_next;

  // Hold blocks and raw blocks at their positions
  logic [         Blocks-1:0]                holds;
  logic [         Blocks-1:0]                holds_next;
  logic [         Blocks-1:0]                raw_seen;
  logic [         Blocks-1:0]                raw_next;

  always_comb begin
    logic [LNL_BLOCK_CNT_W-1:0] position;
    blocks_next = blocks_seen;
    owed_next   = blocks_owed;
    bytes_next  = bytes;
    holds_next  = holds;
    raw_next    = raw_seen;
    if (step_take && failed_row) begin
      if (mode == LNL_MODE_CELL) begin
        blocks_next = '0;
        owed_next   = blocks_left;
        bytes_next  = '0;
        holds_next  = '0;
        raw_next    = '0;
      end
      for (int k = 0; k < Slots; k++) begin
        if (taken[k] && ((mode == LNL_MODE_BLOCK) || (k > 0))) begin
          position = blocks_next;
          if (32'(position) < Blocks) begin
            bytes_next[position[LNL_BLOCK_IDX_W-1:0]] =
                fail_block[k] ? raw_block[k] : dict[index[k]];
            holds_next[position[LNL_BLOCK_IDX_W-1:0]] =
                !fail_block[k] && hold_block_enable && (index[k] == hold_block);
            raw_next[position[LNL_BLOCK_IDX_W-1:0]] = fail_block[k];
          end
          blocks_next = blocks_next + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      blocks_seen <= '0;
      blocks_owed <= '0;
      bytes       <= '0;
      holds       <= '0;
      raw_seen    <= '0;
    end else begin
      blocks_seen <= blocks_next;
      blocks_owed <= owed_next;
      bytes       <= bytes_next;
      holds       <= holds_next;
      raw_seen    <= raw_next;
    end
  end

  // A literal carries every owed byte, the last one possibly cut to the
  // cluster width, and nothing past them
  logic literal_ok;

  always_comb begin
    literal_ok = 1'b1;
    for (int b = 0; b < Blocks; b++) begin
      logic [BlockBits-1:0] got;
      got = literal_data[b*BlockBits+:BlockBits];
      if (LNL_BLOCK_CNT_W'(b) + 1'b1 < blocks_owed) begin
        literal_ok = literal_ok && (got == bytes[b]);
      end else if (LNL_BLOCK_CNT_W'(b) + 1'b1 == blocks_owed) begin
        literal_ok = literal_ok && ((got & ~bytes[b]) == '0);
      end else begin
        literal_ok = literal_ok && (got == '0);
      end
    end
  end

  // A literal holds exactly the owed blocks that came from the hold block
  logic literal_holds_ok;

  always_comb begin
    literal_holds_ok = !cmd_data.hold;
    for (int b = 0; b < Blocks; b++) begin
      if (LNL_BLOCK_CNT_W'(b) < blocks_owed) begin
        literal_holds_ok = literal_holds_ok && (cmd_data.block_mask[b] == holds[b]);
      end else begin
        literal_holds_ok = literal_holds_ok && !cmd_data.block_mask[b];
      end
    end
  end

  // Diagnose bit of the last header, for the record pushed with the mask
  logic header_diagnose;

  always_ff @(posedge clk) begin
    if (header_take) begin
      header_diagnose <= header.diagnose;
    end
  end

  // Mask words read since the header
  logic [           1:0]               mask_reads;
  logic [ MaskReads-2:0][ViewBits-1:0] mask_words;
  logic [LNL_CHAINS-1:0]               mask_expected;

  assign mask_expected = {raw, mask_words[2], mask_words[1], mask_words[0]};

  always_ff @(posedge clk) begin
    if (rst || clear || header_take) begin
      mask_reads <= '0;
    end else if (raw64_take) begin
      mask_reads <= mask_reads + 2'd1;
      if (mask_reads != 2'(MaskReads - 1)) begin
        mask_words[mask_reads] <= raw;
      end
    end
  end

  // One cycle later: the command a row or a header completed
  logic                             group_seen;
  logic                             group_q;
  logic                             literal_q;
  logic                             header_q;
  lnl_cell_entry_t                  group_cell_q;
  logic            [LNL_LOG2_W-1:0] log2_q;
  lnl_cell_entry_t                  last_group_entry;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      group_seen <= 1'b0;
      group_q <= 1'b0;
      literal_q <= 1'b0;
      header_q <= 1'b0;
    end else begin
      group_q <= row_group;
      literal_q <= row_literal;
      header_q <= header_take;
      group_seen <= group_seen || (cmd_push && (cmd_data.kind == LNL_CMD_GROUP));
    end
    group_cell_q <= cells[group_index];
    log2_q <= length_log2;
    if (cmd_push && (cmd_data.kind == LNL_CMD_GROUP)) begin
      last_group_entry <= {cmd_data.hold, cmd_data.cell_sel};
    end
  end

  logic is_group;
  logic is_literal;
  logic is_pattern;
  logic continuation;
  logic [LNL_GROUP_W+3:0] group_size;

  assign is_group = cmd_push && (cmd_data.kind == LNL_CMD_GROUP);
  assign is_literal = cmd_push && (cmd_data.kind == LNL_CMD_LITERAL);
  assign is_pattern = cmd_push && (cmd_data.kind == LNL_CMD_PATTERN);
  assign continuation = is_group && !group_q;
  assign group_size = (LNL_GROUP_W + 4)'(1) << log2_q;

  // Every group and literal is pushed once, the cycle after its row. The group
  // of an overrun is dropped with the error held in that cycle.
  a_account_group_push :
  assert property (@(posedge clk) disable iff (rst || clear) !group_q || is_group || error_held);
  a_account_held_quiet :
  assert property (@(posedge clk) disable iff (rst || clear)
      !error_held || (!cmd_push && !literal_push && !rec_push && !expect_push));
  a_account_literal_push :
  assert property (@(posedge clk) disable iff (rst || clear) !literal_q || is_literal);
  a_account_push_source :
  assert property (@(posedge clk) disable iff (rst || clear)
      !cmd_push || group_q || literal_q || header_q || continuation);
  a_account_literal_lane :
  assert property (@(posedge clk) disable iff (rst || clear) literal_push == is_literal);

  // A group takes the cell entry of its Cell codeword and at most its length
  a_account_group_cell :
  assert property (@(posedge clk) disable iff (rst || clear)
      !group_q || ({cmd_data.hold, cmd_data.cell_sel} == group_cell_q));
  // A hold group holds every block, and any other group none
  a_account_group_mask :
  assert property (@(posedge clk) disable iff (rst || clear)
      !is_group || (cmd_data.block_mask == {Blocks{cmd_data.hold}}));
  a_account_group_count :
  assert property (@(posedge clk) disable iff (rst || clear)
      !group_q || ((cmd_data.count != '0) && ((LNL_GROUP_W + 4)'(cmd_data.count) <= group_size)));
  // A continuation repeats the cell entry of the group it splits
  a_account_continuation :
  assert property (@(posedge clk) disable iff (rst || clear || !group_seen)
      !continuation || ({cmd_data.hold, cmd_data.cell_sel} == last_group_entry));

  // Every Block codeword and raw block of a failed cluster lands in its byte
  a_account_literal :
  assert property (@(posedge clk) disable iff (rst || clear) !literal_q || literal_ok);
  a_account_literal_blocks :
  assert property (@(posedge clk) disable iff (rst || clear)
      !literal_q || (blocks_seen == blocks_owed));
  a_account_literal_holds :
  assert property (@(posedge clk) disable iff (rst || clear) !is_literal || literal_holds_ok);

  // Every pattern follows its header, and expect words and mask words go to
  // their entries unchanged
  a_account_pattern :
  assert property (@(posedge clk) disable iff (rst || clear) !is_pattern || header_q);
  a_account_pattern_clear :
  assert property (@(posedge clk) disable iff (rst || clear)
      !is_pattern || (!cmd_data.hold && (cmd_data.block_mask == '0)));
  a_account_expect :
  assert property (@(posedge clk) disable iff (rst || clear)
      !expect_push || (raw32_take && (expect_data == raw[LNL_EXPECT_BITS-1:0])));
  a_account_mask_record :
  assert property (@(posedge clk) disable iff (rst || clear)
      !(raw64_take && (mask_reads == 2'(MaskReads - 1)))
      || (rec_push && (rec_data.mask == mask_expected) && (rec_data.diagnose == header_diagnose)));
  a_account_header_record :
  assert property (@(posedge clk) disable iff (rst || clear)
      !(rec_push && !raw64_take) || (header_take && (rec_data.seq == header.seq)
      && (rec_data.capture_code == header.capture_code) && (rec_data.compare == header.compare)
      && (rec_data.last == header.last) && (rec_data.diagnose == header.diagnose)
      && !rec_data.lbist));

endmodule
