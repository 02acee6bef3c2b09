// Assertions on the decode controller's queues and lanes
module lnl_decode_queues_chk
  import lnl_pkg::*;
#(
    parameter int unsigned CMD_DEPTH = LNL_CMD_DEPTH
) (
    input logic                                       clk,
    input logic                                       rst,
    input logic                                       clear,
    input logic                                       cmd_push,
    input logic                                       cmd_pop,
    input logic                                       cmd_valid,
    input logic          [         LNL_CMD_CNT_W-1:0] cmd_count,
    input logic                                       literal_push,
    input lnl_cmd_kind_e                              cmd_kind,
    input logic                                       cmd_hold,
    input logic          [LNL_BLOCKS_PER_CLUSTER-1:0] cmd_block_mask,
    input logic                                       rec_push,
    input logic                                       rec_pop,
    input logic                                       rec_valid,
    input logic          [         LNL_REC_CNT_W-1:0] rec_count,
    input logic          [                       1:0] rec_write_ptr,
    input logic          [                       1:0] rec_read_ptr,
    input logic                                       expect_push,
    input logic                                       expect_pop,
    input logic                                       expect_valid,
    input logic          [      LNL_EXPECT_CNT_W-1:0] expect_count
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst || clear);

  // No push into a full queue, no pop from an empty one
  a_cmd_push_room :
  assert property (cmd_push |-> cmd_count < LNL_CMD_CNT_W'(CMD_DEPTH));

  a_cmd_pop_valid :
  assert property (cmd_pop |-> cmd_valid);

  a_rec_push_room :
  assert property (rec_push |-> rec_count < LNL_REC_CNT_W'(LNL_REC_DEPTH));

  a_rec_pop_valid :
  assert property (rec_pop |-> rec_valid);

  a_expect_push_room :
  assert property (expect_push |-> expect_count < LNL_EXPECT_CNT_W'(LNL_EXPECT_DEPTH));

  a_expect_pop_valid :
  assert property (expect_pop |-> expect_valid);

  // Literal data comes with exactly the literal commands
  a_literal_with_cmd :
  assert property (literal_push == (cmd_push && cmd_kind == LNL_CMD_LITERAL));

  // Hold flags by command kind
  a_hold_group_only :
  assert property (cmd_push && cmd_hold |-> cmd_kind == LNL_CMD_GROUP);

  a_group_mask_whole :
  assert property (cmd_push && cmd_kind == LNL_CMD_GROUP
      |-> cmd_block_mask == {LNL_BLOCKS_PER_CLUSTER{cmd_hold}});

  a_pattern_mask_clear :
  assert property (cmd_push && cmd_kind == LNL_CMD_PATTERN |-> cmd_block_mask == '0);

  c_hold_group :
  cover property (cmd_push && cmd_hold);

  c_hold_literal :
  cover property (cmd_push && cmd_kind == LNL_CMD_LITERAL && cmd_block_mask != '0);

  // Record read pointer copy agrees with the queue count
  a_rec_pointers :
  assert property (
      (rec_write_ptr >= rec_read_ptr ?
          rec_write_ptr - rec_read_ptr : rec_write_ptr + 2'd3 - rec_read_ptr) ==
      ((rec_count == 2'd3) ? 2'd0 : rec_count));

endmodule

bind lnl_decode_queues lnl_decode_queues_chk #(
    .CMD_DEPTH(CMD_DEPTH)
) u_decode_queues_chk (
    .clk           (clk),
    .rst           (rst),
    .clear         (clear),
    .cmd_push      (cmd_push),
    .cmd_pop       (cmd.pop),
    .cmd_valid     (cmd.valid),
    .cmd_count     (cmd_count),
    .literal_push  (literal_push),
    .cmd_kind      (cmd_data.kind),
    .cmd_hold      (cmd_data.hold),
    .cmd_block_mask(cmd_data.block_mask),
    .rec_push      (rec_push),
    .rec_pop       (rec.pop),
    .rec_valid     (rec.valid),
    .rec_count     (rec_count),
    .rec_write_ptr (rec_write_ptr),
    .rec_read_ptr  (rec_read_ptr),
    .expect_push   (expect_push),
    .expect_pop    (expect_q.pop),
    .expect_valid  (expect_q.valid),
    .expect_count  (expect_count)
);
