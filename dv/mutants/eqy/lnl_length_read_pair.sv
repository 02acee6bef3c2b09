// Two decode controllers, each with its command former, fed the same session,
// profile, queue pops and decoder outcome. Copy b gets a free log2 length on
// every row that completes no group, copy a the real one. From a common state
// the two copies keep equal registers and equal outputs, so the controller
// and the former read the log2 length only for a row that completes a group.
// Only the stage count may differ, and then only under a stage entry that is
// neither a group nor a continue, for which the former reads no count.
module lnl_length_read_pair
  import lnl_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic          [LNL_PHASE_W-1:0] phase,
    input logic                            armed,
    input logic                            start,
    input logic                            running,
    input logic                            stop,
    input logic                            ended,
    input logic                            lbist_active,
    input logic          [           15:0] lbist_patterns,
    input logic                            lbist_only,
    input lnl_geometry_t                   lbist_geometry,
    input logic          [ LNL_CHAINS-1:0] static_mask,

    input logic                                           take,
    input logic [  LNL_ROW_CODES-1:0]                     taken,
    input logic                                           invalid,
    input logic                                           complete,
    input logic                                           fail_cluster,
    input logic [     LNL_LOG2_W-1:0]                     length_log2,
    input logic [     LNL_LOG2_W-1:0]                     other_log2,
    input logic [  LNL_ROW_CNT_W-1:0]                     blocks_taken,
    input logic [  LNL_ROW_CODES-1:0][   LNL_INDEX_W-1:0] index,
    input logic [  LNL_ROW_CODES-1:0]                     fail_block,
    input logic [  LNL_ROW_CODES-1:0][LNL_BLOCK_BITS-1:0] raw_block,
    input logic [LNL_WINDOW_VIEW-1:0]                     raw,

    input lnl_profile_t   active,
    input lnl_dec_table_t table_active,
    input logic           swap_ok,

    input logic cmd_pop,
    input logic rec_pop,
    input logic expect_pop
);

  lnl_session_if session ();
  lnl_dec_if dec_a ();
  lnl_dec_if dec_b ();
  lnl_profile_if prof_a ();
  lnl_profile_if prof_b ();

  // Shared inputs
  assign session.phase          = phase;
  assign session.armed          = armed;
  assign session.start          = start;
  assign session.running        = running;
  assign session.stop           = stop;
  assign session.ended          = ended;
  assign session.lbist_active   = lbist_active;
  assign session.lbist_patterns = lbist_patterns;
  assign session.lbist_only     = lbist_only;
  assign session.lbist_geometry = lbist_geometry;

  assign prof_a.active          = active;
  assign prof_a.table_active    = table_active;
  assign prof_a.swap_ok         = swap_ok;
  assign prof_a.loop_source     = '0;
  assign prof_a.activated       = 1'b0;
  assign prof_b.active          = active;
  assign prof_b.table_active    = table_active;
  assign prof_b.swap_ok         = swap_ok;
  assign prof_b.loop_source     = '0;
  assign prof_b.activated       = 1'b0;

  assign dec_a.take             = take;
  assign dec_a.taken            = taken;
  assign dec_a.invalid          = invalid;
  assign dec_a.complete         = complete;
  assign dec_a.fail_cluster     = fail_cluster;
  assign dec_a.blocks_taken     = blocks_taken;
  assign dec_a.index            = index;
  assign dec_a.fail_block       = fail_block;
  assign dec_a.raw_block        = raw_block;
  assign dec_a.raw              = raw;
  assign dec_b.take             = take;
  assign dec_b.taken            = taken;
  assign dec_b.invalid          = invalid;
  assign dec_b.complete         = complete;
  assign dec_b.fail_cluster     = fail_cluster;
  assign dec_b.blocks_taken     = blocks_taken;
  assign dec_b.index            = index;
  assign dec_b.fail_block       = fail_block;
  assign dec_b.raw_block        = raw_block;
  assign dec_b.raw              = raw;

  // The log2 length of each copy, as lnl_decoder_length_read shows it
  logic group_row;

  assign group_row = dec_b.go && (dec_b.op == LNL_DEC_STEP) && take && complete &&
      !((dec_b.mode == LNL_MODE_BLOCK) || ((dec_b.mode == LNL_MODE_CELL) && fail_cluster));
  assign dec_a.length_log2 = length_log2;
  assign dec_b.length_log2 = group_row ? length_log2 : other_log2;

  // Copy a
  lnl_stage_t                         stage_a;
  logic                               rec_push_a;
  lnl_record_t                        rec_data_a;
  logic                               header_accept_a;
  logic                               expect_push_a;
  logic        [ LNL_EXPECT_BITS-1:0] expect_data_a;
  logic        [   LNL_CMD_CNT_W-1:0] cmd_count_a;
  logic        [   LNL_REC_CNT_W-1:0] rec_count_a;
  logic        [LNL_EXPECT_CNT_W-1:0] expect_count_a;
  logic                               error_valid_a;
  lnl_error_e                         error_code_a;
  logic                               cmd_push_a;
  lnl_cmd_t                           cmd_data_a;
  logic                               literal_push_a;
  logic        [LNL_CLUSTER_BITS-1:0] literal_data_a;

  lnl_decode_controller u_controller_a (
      .clk          (clk),
      .rst          (rst),
      .session      (session),
      .static_mask  (static_mask),
      .dec          (dec_a),
      .prof         (prof_a),
      .stage        (stage_a),
      .rec_push     (rec_push_a),
      .rec_data     (rec_data_a),
      .header_accept(header_accept_a),
      .expect_push  (expect_push_a),
      .expect_data  (expect_data_a),
      .cmd_pop      (cmd_pop),
      .rec_pop      (rec_pop),
      .expect_pop   (expect_pop),
      .cmd_count    (cmd_count_a),
      .rec_count    (rec_count_a),
      .expect_count (expect_count_a),
      .error_valid  (error_valid_a),
      .error_code   (error_code_a)
  );

  lnl_command_former u_former_a (
      .clk         (clk),
      .rst         (rst),
      .stage       (stage_a),
      .prof        (prof_a),
      .cmd_push    (cmd_push_a),
      .cmd_data    (cmd_data_a),
      .literal_push(literal_push_a),
      .literal_data(literal_data_a)
  );

  // Copy b
  lnl_stage_t                         stage_b;
  logic                               rec_push_b;
  lnl_record_t                        rec_data_b;
  logic                               header_accept_b;
  logic                               expect_push_b;
  logic        [ LNL_EXPECT_BITS-1:0] expect_data_b;
  logic        [   LNL_CMD_CNT_W-1:0] cmd_count_b;
  logic        [   LNL_REC_CNT_W-1:0] rec_count_b;
  logic        [LNL_EXPECT_CNT_W-1:0] expect_count_b;
  logic                               error_valid_b;
  lnl_error_e                         error_code_b;
  logic                               cmd_push_b;
  lnl_cmd_t                           cmd_data_b;
  logic                               literal_push_b;
  logic        [LNL_CLUSTER_BITS-1:0] literal_data_b;

  lnl_decode_controller u_controller_b (
      .clk          (clk),
      .rst          (rst),
      .session      (session),
      .static_mask  (static_mask),
      .dec          (dec_b),
      .prof         (prof_b),
      .stage        (stage_b),
      .rec_push     (rec_push_b),
      .rec_data     (rec_data_b),
      .header_accept(header_accept_b),
      .expect_push  (expect_push_b),
      .expect_data  (expect_data_b),
      .cmd_pop      (cmd_pop),
      .rec_pop      (rec_pop),
      .expect_pop   (expect_pop),
      .cmd_count    (cmd_count_b),
      .rec_count    (rec_count_b),
      .expect_count (expect_count_b),
      .error_valid  (error_valid_b),
      .error_code   (error_code_b)
  );

  lnl_command_former u_former_b (
      .clk         (clk),
      .rst         (rst),
      .stage       (stage_b),
      .prof        (prof_b),
      .cmd_push    (cmd_push_b),
      .cmd_data    (cmd_data_b),
      .literal_push(literal_push_b),
      .literal_data(literal_data_b)
  );

  // Every register of the two copies but the stage count
  logic registers_equal;
  logic count_equal;
  logic count_read;

  assign registers_equal =
      (u_controller_a.state == u_controller_b.state) &&
      (u_controller_a.mode == u_controller_b.mode) &&
      (u_controller_a.blocks_left == u_controller_b.blocks_left) &&
      (u_controller_a.block_index == u_controller_b.block_index) &&
      (u_controller_a.seq_expected == u_controller_b.seq_expected) &&
      (u_controller_a.pattern_next == u_controller_b.pattern_next) &&
      (u_controller_a.pattern_current == u_controller_b.pattern_current) &&
      (u_controller_a.header_current == u_controller_b.header_current) &&
      (u_controller_a.new_mask == u_controller_b.new_mask) &&
      (u_controller_a.mask_word == u_controller_b.mask_word) &&
      (u_controller_a.placed == u_controller_b.placed) &&
      (u_controller_a.slice_pos == u_controller_b.slice_pos) &&
      (u_controller_a.cell_index == u_controller_b.cell_index) &&
      (u_controller_a.group_left == u_controller_b.group_left) &&
      (u_controller_a.expect_left == u_controller_b.expect_left) &&
      (u_controller_a.passes_left == u_controller_b.passes_left) &&
      (u_controller_a.error_valid == u_controller_b.error_valid) &&
      (u_controller_a.error_code == u_controller_b.error_code) &&
      (u_controller_a.cmd_count == u_controller_b.cmd_count) &&
      (u_controller_a.rec_count == u_controller_b.rec_count) &&
      (u_controller_a.expect_count == u_controller_b.expect_count) &&
      (u_controller_a.stage_push == u_controller_b.stage_push) &&
      (u_controller_a.stage_blocks_valid == u_controller_b.stage_blocks_valid) &&
      (u_controller_a.stage_kind == u_controller_b.stage_kind) &&
      (u_controller_a.stage_cell_index == u_controller_b.stage_cell_index) &&
      (u_controller_a.stage_block_slot == u_controller_b.stage_block_slot) &&
      (u_controller_a.stage_block_base == u_controller_b.stage_block_base) &&
      (u_controller_a.stage_index == u_controller_b.stage_index) &&
      (u_controller_a.stage_fail_block == u_controller_b.stage_fail_block) &&
      (u_controller_a.stage_raw_block == u_controller_b.stage_raw_block) &&
      (u_controller_a.stage_short == u_controller_b.stage_short) &&
      (u_former_a.group_entry == u_former_b.group_entry) &&
      (u_former_a.literal_bits == u_former_b.literal_bits) &&
      (u_former_a.literal_hold == u_former_b.literal_hold);
  assign count_equal = (u_controller_a.stage_count == u_controller_b.stage_count);
  assign count_read = (u_controller_a.stage_kind == LNL_STAGE_GROUP) ||
      (u_controller_a.stage_kind == LNL_STAGE_CONTINUE);

  // Everything the copies drive toward the decoder, the profile tables and
  // the queues
  logic outputs_equal;

  assign outputs_equal =
      (dec_a.op == dec_b.op) &&
      (dec_a.go == dec_b.go) &&
      (dec_a.mode == dec_b.mode) &&
      (dec_a.blocks_left == dec_b.blocks_left) &&
      (dec_a.room == dec_b.room) &&
      (prof_a.swap_req == prof_b.swap_req) &&
      (rec_push_a == rec_push_b) &&
      (rec_data_a == rec_data_b) &&
      (header_accept_a == header_accept_b) &&
      (expect_push_a == expect_push_b) &&
      (expect_data_a == expect_data_b) &&
      (cmd_count_a == cmd_count_b) &&
      (rec_count_a == rec_count_b) &&
      (expect_count_a == expect_count_b) &&
      (error_valid_a == error_valid_b) &&
      (error_code_a == error_code_b) &&
      (cmd_push_a == cmd_push_b) &&
      (cmd_data_a == cmd_data_b) &&
      (literal_push_a == literal_push_b) &&
      (literal_data_a == literal_data_b);

  // A common state to start from
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      a_common_state : assume final (registers_equal && count_equal);
    end
    a_group_row : assert final (group_row == u_controller_b.row_group);
    a_registers : assert final (registers_equal);
    a_count : assert final (!count_read || count_equal);
    a_outputs : assert final (outputs_equal);
  end

endmodule
