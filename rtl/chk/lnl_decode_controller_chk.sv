// Assertions and cover points of the decode controller's rows and pushes
module lnl_decode_controller_chk
  import lnl_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst,
    input logic                                    start,
    input logic                                    stop,
    input logic            [                  2:0] state,
    input lnl_dec_mode_e                           mode,
    input logic                                    dec_go,
    input lnl_dec_op_e                             dec_op,
    input logic                                    dec_room,
    input logic            [  LNL_BLOCK_CNT_W-1:0] dec_blocks_left,
    input logic                                    dec_take,
    input logic                                    dec_complete,
    input logic                                    dec_fail_cluster,
    input logic            [    LNL_ROW_CODES-1:0] dec_taken,
    input logic            [    LNL_ROW_CNT_W-1:0] dec_blocks_taken,
    input logic                                    fire_header,
    input logic                                    fire_mask,
    input logic                                    fire_continue,
    input logic                                    fire_row,
    input logic                                    fire_expect,
    input logic                                    row_group,
    input logic                                    row_literal,
    input logic                                    short_cluster,
    input logic                                    header_accept,
    input logic                                    header_new_mask,
    input logic                                    header_swap,
    input logic                                    header_diagnose,
    input logic                                    rec_diagnose,
    input logic            [LNL_CHAIN_COUNT_W-1:0] chain_count,
    input logic            [  LNL_CHAIN_LEN_W-1:0] chain_length,
    input logic                                    complete,
    input logic                                    cmd_push,
    input logic                                    cmd_pushed,
    input lnl_stage_kind_e                         stage_kind,
    input logic            [      LNL_GROUP_W-1:0] stage_count,
    input logic            [    LNL_CMD_CNT_W-1:0] cmd_count,
    input logic                                    cmd_pop,
    input logic            [  LNL_BLOCK_CNT_W-1:0] blocks_left,
    input logic                                    rec_push,
    input logic            [    LNL_REC_CNT_W-1:0] rec_count,
    input logic                                    expect_push,
    input logic            [ LNL_EXPECT_CNT_W-1:0] expect_count,
    input logic                                    swap_req,
    input logic                                    error_detect,
    input lnl_error_e                              error_detect_code,
    input logic                                    error_valid,
    input lnl_error_e                              error_code
);

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_HEADER = 3'd1;
  localparam logic [2:0] ST_CONTINUE = 3'd3;
  localparam logic [2:0] ST_STEP = 3'd4;
  localparam logic [2:0] ST_EXPECT = 3'd5;
  localparam int unsigned GROUP_MAX = 1 << LNL_LOG2_LEN_MAX;
  localparam int unsigned COUNT_W = LNL_CMD_CNT_W + 1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst);

  logic step_go;

  assign step_go = dec_go && (dec_op == LNL_DEC_STEP);

  // Helper state: last cycle's completion, blocks of the failed cluster in
  // progress, and whether the pattern began with a swap
  logic       complete_q;
  logic       literal_q;
  logic       pattern_q;
  logic [4:0] blocks_need;
  logic [4:0] blocks_got;
  logic       swapped;

  always_ff @(posedge clk) begin
    if (rst) begin
      complete_q <= 1'b0;
      literal_q  <= 1'b0;
      pattern_q  <= 1'b0;
    end else begin
      complete_q <= complete;
      literal_q  <= row_literal;
      pattern_q  <= header_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || start) begin
      blocks_need <= '0;
      blocks_got  <= '0;
      swapped     <= 1'b0;
    end else begin
      if (fire_row && mode == LNL_MODE_CELL && dec_fail_cluster) begin
        blocks_need <= 5'(dec_blocks_left);
        blocks_got  <= 5'(dec_blocks_taken);
      end else if (fire_row && mode == LNL_MODE_BLOCK) begin
        blocks_got <= blocks_got + 5'(dec_blocks_taken);
      end
      if (header_accept) begin
        swapped <= header_swap;
      end
    end
  end

  // Codeword and command tallies since the start, as in the decode chain proof
  localparam int unsigned TALLY_W = 8;

  logic               step_fire;
  logic               cell_taken;
  logic               fail_taken;
  logic               length_taken;
  logic [TALLY_W-1:0] cells_taken;
  logic [TALLY_W-1:0] lengths_taken;
  logic [TALLY_W-1:0] fails_taken;
  logic [TALLY_W-1:0] literals_done;
  logic [TALLY_W-1:0] blocks_total;
  logic [TALLY_W-1:0] blocks_owed;
  logic [TALLY_W-1:0] completed;
  logic [TALLY_W-1:0] completed_q;
  logic [TALLY_W-1:0] dropped;
  logic [TALLY_W-1:0] popped;

  assign step_fire = step_go && dec_take;
  assign fail_taken = step_fire && (mode == LNL_MODE_CELL) && dec_fail_cluster;
  assign cell_taken = step_fire && (mode == LNL_MODE_CELL) && !dec_fail_cluster;
  assign length_taken = step_fire && ((mode == LNL_MODE_LENGTH) || (cell_taken && dec_taken[1]));

  always_ff @(posedge clk) begin
    if (rst || start) begin
      cells_taken   <= '0;
      lengths_taken <= '0;
      fails_taken   <= '0;
      literals_done <= '0;
      blocks_total  <= '0;
      blocks_owed   <= '0;
      completed     <= '0;
      completed_q   <= '0;
      dropped       <= '0;
      popped        <= '0;
    end else begin
      cells_taken   <= cells_taken + TALLY_W'(cell_taken);
      lengths_taken <= lengths_taken + TALLY_W'(length_taken);
      fails_taken   <= fails_taken + TALLY_W'(fail_taken);
      literals_done <= literals_done + TALLY_W'(row_literal);
      blocks_total  <= blocks_total + (step_fire ? TALLY_W'(dec_blocks_taken) : '0);
      blocks_owed   <= blocks_owed + (fail_taken ? TALLY_W'(dec_blocks_left) : '0);
      completed     <= completed + TALLY_W'(complete);
      completed_q   <= completed;
      dropped       <= dropped + TALLY_W'(cmd_push && !cmd_pushed);
      popped        <= popped + TALLY_W'(cmd_pop);
    end
  end

  a_cell_length :
  assert property (disable iff (rst || start)
                   cells_taken - lengths_taken == TALLY_W'(mode == LNL_MODE_LENGTH));

  a_fail_literal :
  assert property (disable iff (rst || start)
                   fails_taken - literals_done == TALLY_W'(mode == LNL_MODE_BLOCK));

  a_blocks_owed :
  assert property (disable iff (rst || start)
                   blocks_total == blocks_owed -
                   ((mode == LNL_MODE_BLOCK) ? TALLY_W'(blocks_left) : '0));

  a_commands_conserved :
  assert property (disable iff (rst || start)
                   TALLY_W'(cmd_count) + popped + dropped == completed_q);

  // State and actions
  a_state_known :
  assert property (!$isunknown(state) && !$isunknown(mode));

  a_one_action :
  assert property ($onehot0({fire_header, fire_mask, fire_continue, fire_row, fire_expect}));

  a_one_command :
  assert property ($onehot0({header_accept, fire_continue, row_group, row_literal}));

  a_idle_quiet :
  assert property (state == ST_IDLE |-> !dec_go && !complete && !rec_push && !expect_push);

  a_go_only_with_op :
  assert property (dec_go |-> dec_op != LNL_DEC_NONE);

  a_continue_no_decoder :
  assert property (state == ST_CONTINUE |-> !dec_go);

  a_step_only_in_step :
  assert property (dec_op == LNL_DEC_STEP |-> state == ST_STEP);

  a_header_conditions :
  assert property (dec_go && state == ST_HEADER |->
                   rec_count < LNL_REC_CNT_W'(LNL_REC_DEPTH) &&
                   COUNT_W'(cmd_count) + COUNT_W'(complete_q) < COUNT_W'(LNL_CMD_DEPTH));

  // One command a cycle, staged one cycle after it completes and pushed
  // unless a decode error is held
  a_push_after_complete :
  assert property (cmd_push == complete_q);

  a_pushed_from_stage :
  assert property (cmd_pushed == (cmd_push && !error_valid));

  a_room_counts_stage :
  assert property (dec_room == (COUNT_W'(cmd_count) + COUNT_W'(cmd_push) < COUNT_W'(LNL_CMD_DEPTH)));

  a_complete_with_room :
  assert property (complete |-> COUNT_W'(cmd_count) + COUNT_W'(cmd_push) < COUNT_W'(LNL_CMD_DEPTH));

  a_room_never_exceeded :
  assert property (COUNT_W'(cmd_count) + COUNT_W'(cmd_push) <= COUNT_W'(LNL_CMD_DEPTH));

  a_row_complete_room :
  assert property (step_go && dec_take && dec_complete |-> dec_room);

  // Rows and failed clusters
  a_row_blocks :
  assert property (fire_row |-> dec_blocks_taken <= LNL_ROW_CNT_W'(LNL_ROW_BLOCKS));

  a_block_mode_left :
  assert property (step_go && mode == LNL_MODE_BLOCK |->
                   dec_blocks_left != '0 &&
                   dec_blocks_left <= LNL_BLOCK_CNT_W'(LNL_BLOCKS_PER_CLUSTER));

  a_literal_after_last_block :
  assert property (row_literal && mode == LNL_MODE_BLOCK |->
                   blocks_got + 5'(dec_blocks_taken) == blocks_need);

  a_literal_one_row :
  assert property (row_literal && mode == LNL_MODE_CELL |->
                   5'(dec_blocks_taken) == 5'(dec_blocks_left));

  a_literal_push :
  assert property (cmd_push && stage_kind == LNL_STAGE_LITERAL |-> literal_q);

  // Queue room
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
  assert property (cmd_push && stage_kind inside {LNL_STAGE_GROUP, LNL_STAGE_CONTINUE} |->
                   stage_count != '0 && stage_count <= LNL_GROUP_W'(GROUP_MAX));

  a_kind_known :
  assert property (cmd_push |-> !$isunknown(stage_kind));

  a_expect_in_expect_state :
  assert property (expect_push |-> state == ST_EXPECT);

  a_header_pushes_pattern :
  assert property (cmd_push && stage_kind == LNL_STAGE_PATTERN |-> pattern_q);

  // Diagnose bit of the pattern in progress
  logic diagnose_q;

  always_ff @(posedge clk) begin
    if (rst || start) begin
      diagnose_q <= 1'b0;
    end else if (header_accept) begin
      diagnose_q <= header_diagnose;
    end
  end

  a_record_diagnose :
  assert property (rec_push |-> rec_diagnose == (header_accept ? header_diagnose : diagnose_q));

  // Expect words of the pattern against L, or G x L for a diagnosis pattern
  localparam int unsigned WORDS_W = LNL_CHAIN_LEN_W + LNL_PASS_W;
  localparam int unsigned OUTPUT_LSB_W = $clog2(LNL_OUTPUTS);
  localparam logic [LNL_CHAIN_COUNT_W-1:0] PASS_ROUND = LNL_CHAIN_COUNT_W'(LNL_OUTPUTS - 1);

  logic [ WORDS_W-1:0] words_read;
  logic [ WORDS_W-1:0] words_due;
  logic [LNL_PASS_W:0] passes;

  assign passes = (LNL_PASS_W + 1)'((chain_count + PASS_ROUND) >> OUTPUT_LSB_W);
  assign words_due = diagnose_q ? WORDS_W'(passes) * WORDS_W'(chain_length) :
      WORDS_W'(chain_length);

  always_ff @(posedge clk) begin
    if (rst || start || header_accept) begin
      words_read <= '0;
    end else if (expect_push) begin
      words_read <= words_read + 1'b1;
    end
  end

  a_expect_words_bounded :
  assert property (expect_push |-> words_read < words_due);

  a_expect_section_whole :
  assert property (expect_push && !stop |=> state == ST_EXPECT || start || words_read == words_due);

  // Errors
  a_error_code :
  assert property (error_valid |-> error_code inside {LNL_ERR_FRAMING, LNL_ERR_PROFILE});

  a_error_stops :
  assert property (error_valid && !start |=> state == ST_IDLE);

  // The error leaves through a register, cleared at the start
  logic       detect_q;
  lnl_error_e detect_code_q;

  always_ff @(posedge clk) begin
    if (rst || start) begin
      detect_q      <= 1'b0;
      detect_code_q <= LNL_ERR_NONE;
    end else begin
      detect_q      <= error_detect;
      detect_code_q <= error_detect_code;
    end
  end

  a_error_registered :
  assert property (error_valid == detect_q);

  a_error_code_registered :
  assert property (error_valid |-> error_code == detect_code_q);

  a_error_one_cycle :
  assert property (error_valid |=> !error_valid);

  // While the error is held the controller acts on nothing and pushes nothing
  a_pending_no_request :
  assert property (error_valid |-> !dec_go && !fire_continue && !complete);

  a_pending_no_push :
  assert property (error_valid |-> !cmd_pushed && !rec_push && !expect_push &&
                   !header_accept && !swap_req);

  a_pending_no_error :
  assert property (error_valid |-> !error_detect);

  // Coverage
  c_continuation :
  cover property (fire_continue);

  c_cmd_full_wait :
  cover property (state != ST_IDLE && cmd_count == LNL_CMD_CNT_W'(LNL_CMD_DEPTH));

  c_record_full_wait :
  cover property (state == ST_HEADER && rec_count == LNL_REC_CNT_W'(LNL_REC_DEPTH));

  c_expect_full_wait :
  cover property (state == ST_EXPECT && expect_count == LNL_EXPECT_CNT_W'(LNL_EXPECT_DEPTH));

  c_framing_error :
  cover property (error_valid && error_code == LNL_ERR_FRAMING);

  c_profile_error :
  cover property (error_valid && error_code == LNL_ERR_PROFILE);

  c_command_dropped :
  cover property (cmd_push && !cmd_pushed);

  c_row_cell_length :
  cover property (row_group && mode == LNL_MODE_CELL);

  c_row_length :
  cover property (row_group && mode == LNL_MODE_LENGTH);

  c_row_fail_cluster :
  cover property (row_literal && mode == LNL_MODE_CELL);

  c_row_blocks :
  cover property (row_literal && mode == LNL_MODE_BLOCK);

  c_push_pattern :
  cover property (cmd_push && stage_kind == LNL_STAGE_PATTERN);

  c_push_group :
  cover property (cmd_push && stage_kind inside {LNL_STAGE_GROUP, LNL_STAGE_CONTINUE});

  c_push_literal :
  cover property (cmd_push && stage_kind == LNL_STAGE_LITERAL);

  c_swap_header :
  cover property (header_accept && header_swap);

  c_split_then_swap :
  cover property (fire_continue && swapped);

  c_literal_two_rows :
  cover property (row_literal && mode == LNL_MODE_BLOCK && blocks_need > 5'd4);

  c_short_last_cluster :
  cover property (row_literal && short_cluster);

  c_room_stops_row :
  cover property (step_go && !dec_room && mode == LNL_MODE_LENGTH);

  c_diagnose_record :
  cover property (rec_push && rec_diagnose);

  c_diagnosis_pass_turn :
  cover property (expect_push && diagnose_q && words_read == WORDS_W'(chain_length) - 1'b1 &&
                  chain_count > LNL_CHAIN_COUNT_W'(LNL_OUTPUTS));

  c_diagnosis_section_end :
  cover property (expect_push && diagnose_q && chain_count > LNL_CHAIN_COUNT_W'(LNL_OUTPUTS) &&
                  words_read == words_due - 1'b1);

endmodule

bind lnl_decode_controller lnl_decode_controller_chk u_decode_controller_chk (
    .clk              (clk),
    .rst              (rst),
    .start            (session.start),
    .stop             (session.stop),
    .state            (state),
    .mode             (mode),
    .dec_go           (dec.go),
    .dec_op           (dec.op),
    .dec_room         (dec.room),
    .dec_blocks_left  (dec.blocks_left),
    .dec_take         (dec.take),
    .dec_complete     (dec.complete),
    .dec_fail_cluster (dec.fail_cluster),
    .dec_taken        (dec.taken),
    .dec_blocks_taken (dec.blocks_taken),
    .fire_header      (fire_header),
    .fire_mask        (fire_mask),
    .fire_continue    (fire_continue),
    .fire_row         (fire_row),
    .fire_expect      (fire_expect),
    .row_group        (row_group),
    .row_literal      (row_literal),
    .short_cluster    (at_last_pos && (last_width != 7'd64)),
    .header_accept    (header_accept),
    .header_new_mask  (header.mask_mode == lnl_pkg::LNL_MASK_NEW),
    .header_swap      (header.swap),
    .header_diagnose  (header.diagnose),
    .rec_diagnose     (rec_data.diagnose),
    .chain_count      (geometry.chain_count),
    .chain_length     (geometry.chain_length),
    .complete         (complete),
    .cmd_push         (stage_push),
    .cmd_pushed       (stage.push),
    .stage_kind       (stage_kind),
    .stage_count      (stage_count),
    .cmd_count        (cmd_count),
    .cmd_pop          (cmd_pop),
    .blocks_left      (blocks_left),
    .rec_push         (rec_push),
    .rec_count        (rec_count),
    .expect_push      (fire_expect),
    .expect_count     (expect_count),
    .swap_req         (prof.swap_req),
    .error_detect     (error_detect),
    .error_detect_code(error_detect_code),
    .error_valid      (error_valid),
    .error_code       (error_code)
);
