// Assertions and cover points of the row decoder, sampled on the core clock.
// The decoder has no clock of its own, so the checker is bound or placed where
// the clock and reset are, and it reads the slot signals by hierarchical name.
module lnl_huffman_decoder_chk
  import lnl_pkg::*;
#(
    parameter int unsigned CODE_BITS = LNL_MAX_CODE_LEN
) (
    input logic                                                    clk,
    input logic                                                    rst,
    input lnl_dec_op_e                                             op,
    input logic                                                    go,
    input lnl_dec_mode_e                                           mode,
    input logic                                                    room,
    input logic                                                    take,
    input logic          [   LNL_ROW_CODES-1:0]                    taken,
    input logic                                                    invalid,
    input logic                                                    complete,
    input logic                                                    fail_cluster,
    input logic          [   LNL_ROW_CNT_W-1:0]                    blocks_taken,
    input logic          [   LNL_ROW_CODES-1:0]                    fail_block,
    input logic          [LNL_WINDOW_CNT_W-1:0]                    count,
    input logic          [   LNL_CONSUME_W-1:0]                    consume,
    input logic          [   LNL_WINDOW_VIEW:0]                    consume_sel,
    input logic                                                    starved,
    input logic          [   LNL_ROW_CODES-1:0]                    slot_block,
    input logic          [   LNL_ROW_CODES-1:0]                    slot_completes,
    input logic          [   LNL_ROW_CODES-1:0]                    slot_reached,
    input logic          [   LNL_ROW_CODES-1:0]                    slot_allowed,
    input logic          [   LNL_ROW_CODES-1:0]                    slot_exists,
    input logic          [   LNL_ROW_CODES-1:0]                    slot_valid,
    input logic          [   LNL_ROW_CODES-1:0]                    slot_invalid,
    input logic          [   LNL_ROW_CODES-1:0][LNL_WINDOW_VIEW:0] slot_at,
    input logic          [   LNL_WINDOW_VIEW:0][    CODE_BITS-1:0] length_match,
    input logic          [   LNL_WINDOW_VIEW:0]                    block_raw
);

  localparam int unsigned SLOTS = LNL_ROW_CODES;
  localparam int unsigned POSITIONS = LNL_WINDOW_VIEW + 1;
  localparam int unsigned SUM_W = LNL_CONSUME_W + 2;

  logic             step_go;
  logic [SUM_W-1:0] length_sum;
  logic [SUM_W-1:0] slot_length       [SLOTS];
  logic             thermometer_match;
  logic [SLOTS-1:0] cut_by_edge;
  logic [SLOTS-1:0] cut_by_room;
  logic             view_short;

  assign step_go = go && (op == LNL_DEC_STEP);

  // Slot lengths from the per-offset code lengths, independent of the chain
  always_comb begin
    length_sum = '0;
    for (int k = 0; k < SLOTS; k++) begin
      slot_length[k] = '0;
      for (int p = 0; p < POSITIONS; p++) begin
        if (slot_at[k][p]) begin
          slot_length[k] = SUM_W'(CODE_BITS - $countones(length_match[p]) + 1) +
              ((slot_block[k] && block_raw[p]) ? SUM_W'(LNL_BLOCK_BITS) : '0);
        end
      end
      if (taken[k]) begin
        length_sum += slot_length[k];
      end
    end
  end

  // Limits rise with the length, so the matches form a thermometer
  always_comb begin
    thermometer_match = 1'b1;
    for (int p = 0; p < POSITIONS; p++) begin
      if (((length_match[p] << 1) & ~length_match[p]) != '0) begin
        thermometer_match = 1'b0;
      end
    end
  end

  // Why a row stopped short
  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      cut_by_edge[k] = (k > 0) && slot_reached[k] && slot_allowed[k] && slot_valid[k] && !taken[k];
      cut_by_room[k] = (k > 0) && slot_reached[k] && slot_exists[k] && slot_completes[k] && !room;
    end
  end

  assign view_short = (count < LNL_WINDOW_CNT_W'(LNL_WINDOW_VIEW));

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst);

  // Request
  a_op_legal :
  assert property (op inside {LNL_DEC_NONE, LNL_DEC_STEP, LNL_DEC_RAW32, LNL_DEC_RAW64});
  a_mode_legal :
  assert property (step_go |-> mode inside {LNL_MODE_CELL, LNL_MODE_LENGTH, LNL_MODE_BLOCK});
  a_match_thermometer :
  assert property (thermometer_match);

  // Row rule
  a_taken_thermometer :
  assert property ((taken & (taken + 1'b1)) == '0);
  a_take_is_slot_zero :
  assert property (step_go |-> take == taken[0]);
  a_blocks_capped :
  assert property (blocks_taken <= LNL_ROW_CNT_W'(LNL_ROW_BLOCKS));
  a_blocks_counted :
  assert property (blocks_taken == LNL_ROW_CNT_W'($countones(taken & slot_block)));
  a_one_completion :
  assert property ($countones(taken & slot_completes) <= 1);
  a_nothing_after_completion :
  assert property ((((taken & slot_completes) << 1) & taken) == '0);
  a_complete_flag :
  assert property (complete == ((taken & slot_completes) != '0));
  a_room_for_completion :
  assert property (complete |-> room);
  a_consume_is_length_sum :
  assert property (step_go |-> SUM_W'(consume) == length_sum);
  a_invalid_pushes_nothing :
  assert property (invalid |-> !complete);
  a_invalid_one_slot :
  assert property ($countones(slot_invalid) <= 1);
  a_fail_cluster_slot :
  assert property (fail_cluster |-> mode == LNL_MODE_CELL && taken[0]);
  a_fail_block_taken :
  assert property ((fail_block & ~(taken & slot_block)) == '0);

  // Nothing happens without a request
  a_idle_takes_nothing :
  assert property (!step_go |-> taken == '0 && !invalid && !complete && !fail_cluster);
  a_no_go_consumes_nothing :
  assert property (!go |-> consume == '0 && !take && !starved);
  a_starved_takes_nothing :
  assert property (starved |-> !take);

  // Consume
  a_consume_one_hot :
  assert property ($onehot(consume_sel));
  a_consume_sel_matches :
  assert property (consume_sel[consume]);
  a_consume_in_window :
  assert property (LNL_WINDOW_CNT_W'(consume) <= count);
  a_consume_in_view :
  assert property (consume <= LNL_CONSUME_W'(LNL_WINDOW_VIEW));
  a_raw32_amount :
  assert property (take && op == LNL_DEC_RAW32 |-> consume == LNL_CONSUME_W'(32));
  a_raw64_amount :
  assert property (take && op == LNL_DEC_RAW64 |-> consume == LNL_CONSUME_W'(64));

  // Row shapes
  c_cell_length :
  cover property (step_go && mode == LNL_MODE_CELL && taken[1] && !fail_cluster);
  c_fail_cluster_1 :
  cover property (fail_cluster && blocks_taken == LNL_ROW_CNT_W'(1));
  c_fail_cluster_2 :
  cover property (fail_cluster && blocks_taken == LNL_ROW_CNT_W'(2));
  c_fail_cluster_3 :
  cover property (fail_cluster && blocks_taken == LNL_ROW_CNT_W'(3));
  c_fail_cluster_4 :
  cover property (fail_cluster && blocks_taken == LNL_ROW_CNT_W'(4));
  c_blocks_1 :
  cover property (step_go && mode == LNL_MODE_BLOCK && blocks_taken == LNL_ROW_CNT_W'(1));
  c_blocks_2 :
  cover property (step_go && mode == LNL_MODE_BLOCK && blocks_taken == LNL_ROW_CNT_W'(2));
  c_blocks_3 :
  cover property (step_go && mode == LNL_MODE_BLOCK && blocks_taken == LNL_ROW_CNT_W'(3));
  c_blocks_4 :
  cover property (step_go && mode == LNL_MODE_BLOCK && blocks_taken == LNL_ROW_CNT_W'(4));
  c_length_alone :
  cover property (step_go && mode == LNL_MODE_LENGTH && taken[0]);
  c_cell_alone :
  cover property (step_go && mode == LNL_MODE_CELL && taken == LNL_ROW_CODES'(1));

  // Rows cut short
  c_cut_by_window_edge :
  cover property (step_go && taken[0] && cut_by_edge != '0 && view_short);
  c_cut_by_view_edge :
  cover property (step_go && taken[0] && cut_by_edge != '0 && !view_short);
  c_cut_by_room :
  cover property (step_go && taken[0] && cut_by_room != '0);

  // Invalid codeword at every slot
  c_invalid_slot_0 :
  cover property (slot_invalid[0]);
  c_invalid_slot_1 :
  cover property (slot_invalid[1]);
  c_invalid_slot_2 :
  cover property (slot_invalid[2]);
  c_invalid_slot_3 :
  cover property (slot_invalid[3]);
  c_invalid_slot_4 :
  cover property (slot_invalid[4]);
  c_raw_block_4 :
  cover property (fail_block[4]);

endmodule
