// Assertions on the decode controller's actions and pushes
module lnl_decode_controller_chk
  import lnl_pkg::*;
(
    input logic                               clk,
    input logic                               rst,
    input logic                               start,
    input logic        [                 2:0] state,
    input logic                               dec_go,
    input lnl_dec_op_e                        dec_op,
    input logic                               fire_header,
    input logic                               fire_mask,
    input logic                               fire_continue,
    input logic                               fire_cell,
    input logic                               fire_length,
    input logic                               fire_block,
    input logic                               fire_expect,
    input logic                               header_accept,
    input logic                               header_new_mask,
    input logic                               cmd_push,
    input lnl_cmd_t                           cmd_data,
    input logic        [   LNL_CMD_CNT_W-1:0] cmd_count,
    input logic                               rec_push,
    input logic        [   LNL_REC_CNT_W-1:0] rec_count,
    input logic                               expect_push,
    input logic        [LNL_EXPECT_CNT_W-1:0] expect_count,
    input logic                               error_valid,
    input lnl_error_e                         error_code
);

  localparam logic [2:0] StIdle = 3'd0;
  localparam logic [2:0] StHeader = 3'd1;
  localparam logic [2:0] StContinue = 3'd3;
  localparam logic [2:0] StExpect = 3'd7;
  localparam int unsigned GroupMax = 1 << LNL_LOG2_LEN_MAX;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst);

  // State and actions
  a_state_known :
  assert property (!$isunknown(state));

  a_one_action :
  assert property ($onehot0(
      {fire_header, fire_mask, fire_continue, fire_cell, fire_length, fire_block, fire_expect}
  ));

  a_idle_quiet :
  assert property (state == StIdle |-> !dec_go && !cmd_push && !rec_push && !expect_push);

  a_go_only_with_op :
  assert property (dec_go |-> dec_op != LNL_DEC_NONE);

  a_continue_no_decoder :
  assert property (state == StContinue |-> !dec_go);

  a_header_conditions :
  assert property (dec_go && state == StHeader |->
                   rec_count < LNL_REC_CNT_W'(LNL_REC_DEPTH) &&
                   cmd_count < LNL_CMD_CNT_W'(LNL_CMD_DEPTH));

  // Queue room
  a_cmd_room :
  assert property (cmd_push |-> cmd_count < LNL_CMD_CNT_W'(LNL_CMD_DEPTH));

  a_rec_room :
  assert property (rec_push |-> rec_count < LNL_REC_CNT_W'(LNL_REC_DEPTH));

  a_expect_room :
  assert property (expect_push |-> expect_count < LNL_EXPECT_CNT_W'(LNL_EXPECT_DEPTH));

  a_counts_bounded :
  assert property (cmd_count <= LNL_CMD_CNT_W'(LNL_CMD_DEPTH) &&
                   rec_count <= LNL_REC_CNT_W'(LNL_REC_DEPTH) &&
                   expect_count <= LNL_EXPECT_CNT_W'(LNL_EXPECT_DEPTH));

  // One record per accepted header
  logic record_owed;

  always_ff @(posedge clk) begin
    if (rst || start) begin
      record_owed <= 1'b0;
    end else if (header_accept && header_new_mask) begin
      record_owed <= 1'b1;
    end else if (rec_push) begin
      record_owed <= 1'b0;
    end
  end

  a_header_after_record :
  assert property (header_accept |-> !record_owed);

  a_record_per_header :
  assert property (rec_push |-> (header_accept && !header_new_mask) ^ record_owed);

  a_group_size :
  assert property (cmd_push && cmd_data.kind == LNL_CMD_GROUP |->
                   cmd_data.count != '0 && cmd_data.count <= LNL_GROUP_W'(GroupMax));

  a_kind_known :
  assert property (cmd_push |-> cmd_data.kind inside {LNL_CMD_GROUP, LNL_CMD_LITERAL,
                                                      LNL_CMD_PATTERN});

  a_expect_in_expect_state :
  assert property (expect_push |-> state == StExpect);

  a_header_pushes_pattern :
  assert property (header_accept |-> cmd_push);

  // Errors
  a_error_code :
  assert property (error_valid |-> error_code inside {LNL_ERR_FRAMING, LNL_ERR_PROFILE});

  a_error_stops :
  assert property (error_valid && !start |=> state == StIdle);

  // Coverage
  c_continuation :
  cover property (fire_continue);

  c_cmd_full_wait :
  cover property (state != StIdle && !dec_go && cmd_count == LNL_CMD_CNT_W'(LNL_CMD_DEPTH));

  c_record_full_wait :
  cover property (state == StHeader && rec_count == LNL_REC_CNT_W'(LNL_REC_DEPTH));

  c_expect_full_wait :
  cover property (state == StExpect && expect_count == LNL_EXPECT_CNT_W'(LNL_EXPECT_DEPTH));

  c_framing_error :
  cover property (error_valid && error_code == LNL_ERR_FRAMING);

  c_profile_error :
  cover property (error_valid && error_code == LNL_ERR_PROFILE);

endmodule

bind lnl_decode_controller lnl_decode_controller_chk u_decode_controller_chk (
    .clk            (clk),
    .rst            (rst),
    .start          (session.start),
    .state          (state),
    .dec_go         (dec.go),
    .dec_op         (dec.op),
    .fire_header    (fire_header),
    .fire_mask      (fire_mask),
    .fire_continue  (fire_continue),
    .fire_cell      (fire_cell),
    .fire_length    (fire_length),
    .fire_block     (fire_block),
    .fire_expect    (fire_expect),
    .header_accept  (header_accept),
    .header_new_mask(header.mask_mode == lnl_pkg::LNL_MASK_NEW),
    .cmd_push       (cmd_push),
    .cmd_data       (cmd_data),
    .cmd_count      (cmd_count),
    .rec_push       (rec_push),
    .rec_count      (rec_count),
    .expect_push    (fire_expect),
    .expect_count   (expect_count),
    .error_valid    (error_valid),
    .error_code     (error_code)
);
