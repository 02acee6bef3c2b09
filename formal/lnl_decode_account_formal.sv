// Entry account of the decode controller and command formation: every
// command, literal, record and expect entry pushed toward the queues against
// the codewords and raw fields the decoder took. The queues and the slice
// assembler are left out, because nothing they hold flows back. The
// controller counts queue room from the pops alone and ignores a pop of an
// empty queue, so free pops cover every taker.
module lnl_decode_account_formal
  import lnl_pkg::*;
#(
    parameter int unsigned MAX_LENGTH = 4
) (
    input logic                                                      clk,
    input logic                                                      rst,
    input logic          [ LNL_WINDOW_VIEW-1:0]                      window_bits,
    input logic          [LNL_WINDOW_CNT_W-1:0]                      window_count,
    input logic          [LNL_MAX_CODE_LEN-1:0][LNL_LEN_COUNT_W-1:0] len_count_in,
    input logic          [     LNL_INDEX_W-1:0]                      fail_cluster_in,
    input logic          [     LNL_INDEX_W-1:0]                      fail_block_in,
    input logic          [       LNL_CODES-1:0][     LNL_LOG2_W-1:0] log2_len_in,
    input lnl_cell_t     [       LNL_CODES-1:0]                      cells_in,
    input logic          [       LNL_CODES-1:0]                      hold_cells_in,
    input logic          [     LNL_INDEX_W-1:0]                      hold_block_in,
    input logic                                                      hold_block_enable_in,
    input logic          [       LNL_CODES-1:0][ LNL_BLOCK_BITS-1:0] dict_in,
    input lnl_geometry_t                                             geometry_in,
    input logic          [      LNL_CHAINS-1:0]                      static_mask,
    input logic                                                      cmd_pop,
    input logic                                                      rec_pop,
    input logic                                                      expect_pop
);

  lnl_session_if session ();
  lnl_dec_if dec ();
  lnl_profile_if prof ();

  // Decoder, controller and command formation, connected as in the core. The
  // rows are proved in lnl_huffman_decoder.sby, so the decoder is built for
  // the reduced code length here.
  logic                               started;
  logic                               error_valid;
  logic                               cmd_push;
  lnl_cmd_t                           cmd_data;
  logic                               literal_push;
  logic        [LNL_CLUSTER_BITS-1:0] literal_data;
  logic                               rec_push;
  lnl_record_t                        rec_data;
  logic                               header_accept;
  logic                               expect_push;
  logic        [ LNL_EXPECT_BITS-1:0] expect_data;
  logic        [   LNL_CMD_CNT_W-1:0] cmd_count;
  logic        [   LNL_REC_CNT_W-1:0] rec_count;
  logic        [LNL_EXPECT_CNT_W-1:0] expect_count;

  lnl_decode_front_formal #(
      .MAX_LENGTH(MAX_LENGTH),
      .CODE_BITS (MAX_LENGTH)
  ) u_front (
      .clk                 (clk),
      .rst                 (rst),
      .window_bits         (window_bits),
      .window_count        (window_count),
      .len_count_in        (len_count_in),
      .fail_cluster_in     (fail_cluster_in),
      .fail_block_in       (fail_block_in),
      .log2_len_in         (log2_len_in),
      .cells_in            (cells_in),
      .hold_cells_in       (hold_cells_in),
      .hold_block_in       (hold_block_in),
      .hold_block_enable_in(hold_block_enable_in),
      .dict_in             (dict_in),
      .geometry_in         (geometry_in),
      .static_mask         (static_mask),
      .cmd_pop             (cmd_pop),
      .rec_pop             (rec_pop),
      .expect_pop          (expect_pop),
      .session             (session),
      .dec                 (dec),
      .prof                (prof),
      .started             (started),
      .error_valid         (error_valid),
      .cmd_push            (cmd_push),
      .cmd_data            (cmd_data),
      .literal_push        (literal_push),
      .literal_data        (literal_data),
      .rec_push            (rec_push),
      .rec_data            (rec_data),
      .header_accept       (header_accept),
      .expect_push         (expect_push),
      .expect_data         (expect_data),
      .cmd_count           (cmd_count),
      .rec_count           (rec_count),
      .expect_count        (expect_count)
  );

  lnl_decode_account_formal_chk u_account_formal_chk (
      .clk              (clk),
      .rst              (rst),
      .clear            (session.start),
      .op               (dec.op),
      .go               (dec.go),
      .mode             (dec.mode),
      .blocks_left      (dec.blocks_left),
      .take             (dec.take),
      .taken            (dec.taken),
      .complete         (dec.complete),
      .fail_cluster     (dec.fail_cluster),
      .length_log2      (dec.length_log2),
      .index            (dec.index),
      .fail_block       (dec.fail_block),
      .raw_block        (dec.raw_block),
      .raw              (dec.raw),
      .cells            (prof.active.cells),
      .dict             (prof.active.dict),
      .hold_block       (prof.active.hold_block),
      .hold_block_enable(prof.active.hold_block_enable),
      .cmd_push         (cmd_push),
      .cmd_data         (cmd_data),
      .literal_push     (literal_push),
      .literal_data     (literal_data),
      .rec_push         (rec_push),
      .rec_data         (rec_data),
      .expect_push      (expect_push),
      .expect_data      (expect_data),
      .error_held       (error_valid)
  );

  // Strengthening invariants for the induction task. They tie the account's
  // own state to the controller and the command former, so that a step from
  // any state that meets them keeps them.
  localparam logic [2:0] STATE_MASK = 3'd2;
  localparam logic [2:0] STATE_CONTINUE = 3'd3;
  localparam logic [2:0] STATE_STEP = 3'd4;
  localparam int unsigned BLOCKS = LNL_BLOCKS_PER_CLUSTER;
  localparam int unsigned BLOCK_BITS = LNL_BLOCK_BITS;

  logic [2:0] state;
  logic       block_mode;

  assign state      = 3'(u_front.u_controller.state);
  assign block_mode = (u_front.u_controller.mode == LNL_MODE_BLOCK);

  always_comb begin
    if (started && !rst && !session.start) begin
      // Groups and their cell entries
      i_cell_index :
      assert ((u_front.u_controller.mode != LNL_MODE_LENGTH)
          || (u_account_formal_chk.cell_index == u_front.u_controller.cell_index));
      i_group_stage :
      assert (u_account_formal_chk.group_q
          == (u_front.u_controller.stage_push && (u_front.u_controller.stage_kind == LNL_STAGE_GROUP)));
      i_group_cell :
      assert (!u_account_formal_chk.group_q
          || (u_account_formal_chk.group_cell_q == prof.active.cells[u_front.u_controller.stage_cell_index]));
      i_last_group :
      assert (!u_account_formal_chk.group_seen
          || (u_front.u_former.group_entry == u_account_formal_chk.last_group_entry));
      i_group_size :
      assert (!u_account_formal_chk.group_q || ((u_front.u_controller.stage_count != '0)
          && ((LNL_GROUP_W + 4)'(u_front.u_controller.stage_count) <= u_account_formal_chk.group_size)));
      i_placed_step :
      assert ((state != STATE_STEP) || (u_front.u_controller.placed < u_front.u_controller.pattern_clusters));
      i_placed_start :
      assert (((state != STATE_MASK) && (state != STATE_CONTINUE)) || (u_front.u_controller.placed == '0));
      i_mode_state :
      assert ((u_front.u_controller.mode == LNL_MODE_CELL) || (state == STATE_STEP) || (state == '0));

      // Mask words
      i_mask_reads :
      assert ((state != STATE_MASK) || (u_account_formal_chk.mask_reads == u_front.u_controller.mask_word));
      i_mask_diagnose :
      assert ((state != STATE_MASK)
          || (u_account_formal_chk.header_diagnose == u_front.u_controller.header_current.diagnose));

      // Failed cluster in progress
      i_literal_stage :
      assert (u_account_formal_chk.literal_q
          == (u_front.u_controller.stage_push && (u_front.u_controller.stage_kind == LNL_STAGE_LITERAL)));
      i_blocks_seen :
      assert (!block_mode || (u_account_formal_chk.blocks_seen
          == LNL_BLOCK_CNT_W'(u_front.u_controller.block_index)));
      i_blocks_left :
      assert (!block_mode || ((u_front.u_controller.blocks_left != '0)
          && (u_front.u_controller.blocks_left <= u_account_formal_chk.blocks_owed)
          && (u_account_formal_chk.blocks_owed
          == u_account_formal_chk.blocks_seen + u_front.u_controller.blocks_left)));
      i_blocks_owed :
      assert (!(block_mode || u_account_formal_chk.literal_q)
          || (u_account_formal_chk.blocks_owed == (u_front.u_controller.stage_short ?
          u_front.u_controller.last_blocks : LNL_BLOCK_CNT_W'(BLOCKS))));
      i_short :
      assert (!block_mode || (u_front.u_controller.stage_short == u_front.u_controller.at_last_pos));
    end
  end

  // Expect words of the pattern in progress against L, or G x L with
  // G = ceil(chain_count / 16) for a diagnosis pattern. The count restarts
  // outside the expect state, so it still holds the whole section in the
  // cycle after the last word.
  localparam logic [2:0] STATE_EXPECT = 3'd5;
  localparam int unsigned WORDS_W = LNL_CHAIN_LEN_W + LNL_PASS_W;
  localparam int unsigned OUTPUT_LSB_W = $clog2(LNL_OUTPUTS);
  localparam logic [LNL_CHAIN_COUNT_W-1:0] PASS_ROUND = LNL_CHAIN_COUNT_W'(LNL_OUTPUTS - 1);

  logic [LNL_CHAIN_LEN_W-1:0] length;
  logic [       LNL_PASS_W:0] passes;
  logic [        WORDS_W-1:0] words_due;
  logic [        WORDS_W-1:0] words_read;
  logic [        WORDS_W-1:0] words_counted;
  logic                       expect_q;

  assign length = prof.active.geometry.chain_length;
  assign passes = (LNL_PASS_W + 1)'((prof.active.geometry.chain_count + PASS_ROUND) >> OUTPUT_LSB_W);
  assign words_due = u_front.u_controller.header_current.diagnose ?
      WORDS_W'(passes) * WORDS_W'(length) : WORDS_W'(length);
  assign words_counted = WORDS_W'(u_front.u_controller.extra_passes - u_front.u_controller.passes_left)
      * WORDS_W'(length) + WORDS_W'(length - u_front.u_controller.expect_left);

  always_ff @(posedge clk) begin
    if (rst || session.start || (state != STATE_EXPECT)) begin
      words_read <= '0;
    end else if (expect_push) begin
      words_read <= words_read + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || session.start) begin
      expect_q <= 1'b0;
    end else begin
      expect_q <= expect_push;
    end
  end

  always_comb begin
    if (started && !rst && !session.start) begin
      a_expect_words_bounded : assert (!expect_push || (words_read < words_due));
      a_expect_section_whole :
      assert (!expect_q || (state == STATE_EXPECT) || (words_read == words_due));

      i_expect_left :
      assert ((state != STATE_EXPECT) || ((u_front.u_controller.expect_left != '0)
          && (u_front.u_controller.expect_left <= length)));
      i_passes_left :
      assert ((state != STATE_EXPECT)
          || (u_front.u_controller.passes_left <= u_front.u_controller.extra_passes));
      i_expect_words : assert ((state != STATE_EXPECT) || (words_read == words_counted));
    end
  end

  // Every kind of entry can be pushed
  always_comb begin
    if (started && !rst && !session.start) begin
      c_group : cover (u_account_formal_chk.group_q);
      c_continuation : cover (u_account_formal_chk.continuation);
      c_hold_continuation : cover (u_account_formal_chk.continuation && cmd_data.hold);
      c_hold_block_beside_raw :
      cover (u_account_formal_chk.literal_q && (cmd_data.block_mask != '0)
          && (u_account_formal_chk.raw_seen != '0));
      c_literal_one_row :
      cover (u_account_formal_chk.literal_q && !block_mode
          && (u_account_formal_chk.blocks_owed == LNL_BLOCK_CNT_W'(2)));
      c_literal_two_rows :
      cover (u_account_formal_chk.literal_q
          && (u_account_formal_chk.blocks_owed > LNL_BLOCK_CNT_W'(4)));
      c_mask_record : cover (rec_push && (state == STATE_MASK));
      c_expect : cover (expect_push);
      c_diagnosis_section_end :
      cover (expect_push && u_front.u_controller.header_current.diagnose && (passes > 5'd1)
          && (words_read == words_due - 1'b1));
    end
  end

  for (genvar w = 0; w < LNL_MASK_READS - 1; w++) begin : g_mask_invariant
    always_comb begin
      if (started && !rst && !session.start && (state == STATE_MASK)
          && (2'(w) < u_front.u_controller.mask_word)) begin
        i_mask_word :
        assert (u_account_formal_chk.mask_words[w]
            == u_front.u_controller.new_mask[w*LNL_WINDOW_VIEW+:LNL_WINDOW_VIEW]);
      end
    end
  end

  for (genvar b = 0; b < BLOCKS; b++) begin : g_literal_invariant
    always_comb begin
      if (started && !rst && !session.start && (block_mode || u_account_formal_chk.literal_q)
          && (LNL_BLOCK_CNT_W'(b) < u_account_formal_chk.blocks_seen)) begin
        i_literal_byte :
        assert (u_front.u_former.literal_merged[b*BLOCK_BITS+:BLOCK_BITS] == u_account_formal_chk.bytes[b]);
        i_literal_hold : assert (u_front.u_former.hold_merged[b] == u_account_formal_chk.holds[b]);
      end
    end
  end

endmodule
