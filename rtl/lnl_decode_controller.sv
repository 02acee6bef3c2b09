// Decode controller: asks the Huffman decoder for one header, mask word, expect
// word or codeword row a cycle and turns what it takes into command stage
// entries, pattern records and expect words. The decode mode, the pattern
// position and the block count of the next failed cluster are updated in the
// cycle of the row, with the Length outcome picked from precomputed
// candidates, so the next row can start at once. The row is held one cycle in
// the command stage, whose registers face the queues, and we count queue room
// from our own pushes and the queues' pops. A decode error leaves through a
// register, and while it is held we take nothing and push nothing.
module lnl_decode_controller
  import lnl_pkg::*;
(
    input logic clk,
    input logic rst,

          lnl_session_if.unit                    session,
    input logic                 [LNL_CHAINS-1:0] static_mask,
          lnl_dec_if.controller                  dec,
          lnl_profile_if.user                    prof,

    // Toward the queues
    output lnl_stage_t                        stage,
    output logic                              rec_push,
    output lnl_record_t                       rec_data,
    output logic                              header_accept,
    output logic                              expect_push,
    output logic        [LNL_EXPECT_BITS-1:0] expect_data,

    // Queue pops and the room counts kept from them
    input  logic                        cmd_pop,
    input  logic                        rec_pop,
    input  logic                        expect_pop,
    output logic [   LNL_CMD_CNT_W-1:0] cmd_count,
    output logic [   LNL_REC_CNT_W-1:0] rec_count,
    output logic [LNL_EXPECT_CNT_W-1:0] expect_count,

    // Registered decode error, high for the one cycle after detection
    output logic       error_valid,
    output lnl_error_e error_code
);

  localparam int unsigned CLUSTERS_W = LNL_PATTERN_CLUSTERS_W;
  localparam int unsigned LENGTHS_W = LNL_LOG2_LEN_MAX + 1;
  localparam int unsigned LENGTHS = 1 << LNL_LOG2_W;
  localparam int unsigned CLUSTER_LSB_W = $clog2(LNL_CLUSTER_BITS);
  localparam int unsigned HEADER_BODY_W = LNL_HEADER_BITS - 4;
  localparam int unsigned MASK_HELD_W = LNL_CHAINS - LNL_WINDOW_VIEW;
  localparam int unsigned SLOTS = LNL_ROW_CODES;
  localparam int unsigned POSITION_W = LNL_BLOCK_IDX_W;
  localparam int unsigned OUTPUT_LSB_W = $clog2(LNL_OUTPUTS);
  localparam logic [LNL_CMD_CNT_W-1:0] CMD_DEPTH = LNL_CMD_CNT_W'(LNL_CMD_DEPTH);
  localparam logic [LNL_REC_CNT_W-1:0] REC_DEPTH = LNL_REC_CNT_W'(LNL_REC_DEPTH);
  localparam logic [LNL_EXPECT_CNT_W-1:0] EXPECT_DEPTH = LNL_EXPECT_CNT_W'(LNL_EXPECT_DEPTH);
  localparam logic [LNL_BLOCK_CNT_W-1:0] FULL_BLOCKS = LNL_BLOCK_CNT_W'(LNL_BLOCKS_PER_CLUSTER);

  typedef enum logic [2:0] {
    ST_IDLE     = 3'd0,
    ST_HEADER   = 3'd1,
    ST_MASK     = 3'd2,
    ST_CONTINUE = 3'd3,
    ST_STEP     = 3'd4,
    ST_EXPECT   = 3'd5
  } state_e;

  // Clusters of a slice, 1 to 4, and small modulo helpers
  function automatic logic [2:0] slice_clusters(logic [LNL_CHAIN_COUNT_W-1:0] chain_count);
    return 3'(chain_count[LNL_CHAIN_COUNT_W-1:CLUSTER_LSB_W]) +
        3'(chain_count[CLUSTER_LSB_W-1:0] != '0);
  endfunction

  function automatic logic [1:0] mod3_small(logic [4:0] value);
    logic [2:0] digits;
    digits = 3'(value[1:0]) + 3'(value[3:2]) + 3'(value[4]);
    case (digits)
      3'd0, 3'd3, 3'd6: return 2'd0;
      3'd1, 3'd4, 3'd7: return 2'd1;
      default: return 2'd2;
    endcase
  endfunction

  // Four is one modulo three, so the base-4 digit sum keeps the residue
  function automatic logic [1:0] mod3(logic [CLUSTERS_W-1:0] value);
    logic [4:0] digits;
    digits = 5'(value[12]);
    for (int d = 0; d < 6; d++) begin
      digits += 5'(value[2*d+:2]);
    end
    return mod3_small(digits);
  endfunction

  function automatic logic [1:0] mod_clusters(logic [CLUSTERS_W-1:0] value, logic [2:0] k);
    case (k)
      3'd2: return {1'b0, value[0]};
      3'd3: return mod3(value);
      3'd4: return value[1:0];
      default: return 2'd0;
    endcase
  endfunction

  // Slice position after a whole group of 2^log2 clusters
  function automatic logic [1:0] advance_group(logic [1:0] pos, logic [LNL_LOG2_W-1:0] log2,
                                               logic [2:0] k);
    logic [1:0] step;
    case (k)
      3'd2: step = (log2 == '0) ? 2'd1 : 2'd0;
      3'd3: step = log2[0] ? 2'd2 : 2'd1;
      3'd4: step = (log2 == '0) ? 2'd1 : ((log2 == 4'd1) ? 2'd2 : 2'd0);
      default: step = 2'd0;
    endcase
    if (k == 3'd3) begin
      return mod3_small(5'(pos) + 5'(step));
    end
    if (k == 3'd2) begin
      return {1'b0, pos[0] ^ step[0]};
    end
    if (k == 3'd4) begin
      return pos + step;
    end
    return 2'd0;
  endfunction

  // The record takes only some header fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lnl_record_t make_record(lnl_header_t header, logic [15:0] pattern,
                                              logic [LNL_CHAINS-1:0] mask);
    lnl_record_t record;
    record = '0;
    record.tp_entry = header.tp_entry;
    record.pattern = pattern;
    record.seq = header.seq;
    record.capture_code = header.capture_code;
    record.compare = header.compare;
    record.diagnose = header.diagnose;
    record.last = header.last;
    record.lbist = 1'b0;
    record.mask = mask;
    return record;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  state_e state;
  lnl_dec_mode_e mode;
  logic [LNL_BLOCK_CNT_W-1:0] blocks_left;
  logic [LNL_BLOCK_IDX_W-1:0] block_index;
  logic [7:0] seq_expected;
  logic [15:0] pattern_next;
  logic [15:0] pattern_current;
  lnl_header_t header_current;
  logic [LNL_CHAINS-1:0] new_mask;
  logic [1:0] mask_word;
  logic [CLUSTERS_W-1:0] placed;
  logic [1:0] slice_pos;
  logic [LNL_INDEX_W-1:0] cell_index;
  logic [LNL_GROUP_W-1:0] group_left;
  logic [LNL_CHAIN_LEN_W-1:0] expect_left;
  logic [LNL_PASS_W-1:0] passes_left;

  // Pattern geometry, valid from the cycle after the header
  lnl_geometry_t geometry;
  logic [2:0] clusters_per_slice;
  logic [1:0] last_pos;
  logic [CLUSTERS_W-1:0] pattern_clusters;
  logic [CLUSTERS_W-1:0] pattern_left;
  logic at_last_pos;
  logic [6:0] last_width;
  logic [LNL_BLOCK_CNT_W-1:0] last_blocks;
  logic [LNL_BLOCK_CNT_W-1:0] cluster_blocks;

  assign geometry = prof.active.geometry;
  assign clusters_per_slice = slice_clusters(geometry.chain_count);
  assign last_pos = 2'(clusters_per_slice - 3'd1);

  always_comb begin
    case (clusters_per_slice)
      3'd2: pattern_clusters = CLUSTERS_W'({geometry.chain_length, 1'b0});
      3'd3:
      pattern_clusters = CLUSTERS_W'({geometry.chain_length, 1'b0}) + CLUSTERS_W'(geometry.chain_length);
      3'd4: pattern_clusters = CLUSTERS_W'({geometry.chain_length, 2'b00});
      default: pattern_clusters = CLUSTERS_W'(geometry.chain_length);
    endcase
  end

  assign pattern_left = pattern_clusters - placed;

  // Passes after the first, one per 16 chains beyond the first 16
  logic [LNL_PASS_W-1:0] extra_passes;

  assign extra_passes = header_current.diagnose ?
      LNL_PASS_W'((geometry.chain_count - 1'b1) >> OUTPUT_LSB_W) : '0;

  // Width and block count of the next cluster
  assign at_last_pos = (slice_pos == last_pos);
  assign last_width = {
    geometry.chain_count[CLUSTER_LSB_W-1:0] == '0, geometry.chain_count[CLUSTER_LSB_W-1:0]
  };
  assign last_blocks = LNL_BLOCK_CNT_W'((last_width + 7'd7) >> 3);
  assign cluster_blocks = at_last_pos ? last_blocks : FULL_BLOCKS;

  // Outcome of a Length codeword for every group length, from registered state
  // only. The log2 value arrives late in the cycle and just selects one.
  logic [LENGTHS-1:0][CLUSTERS_W-1:0] run_clusters;
  logic [LENGTHS-1:0][CLUSTERS_W-1:0] run_placed;
  logic [LENGTHS-1:0][LNL_GROUP_W-1:0] run_left;
  logic [LENGTHS-1:0][1:0] run_pos;
  logic [LENGTHS-1:0] run_done;
  logic [LENGTHS-1:0] run_overrun;

  always_comb begin
    for (int l = 0; l < LENGTHS; l++) begin
      logic [CLUSTERS_W-1:0] size;
      logic fits;
      logic fills;
      size = CLUSTERS_W'(1) << ((l < LENGTHS_W) ? l : LNL_LOG2_LEN_MAX);
      fits = (pattern_left >= size);
      fills = (pattern_left == size);
      run_clusters[l] = fits ? size : pattern_left;
      run_placed[l] = placed + run_clusters[l];
      run_left[l] = fits ? '0 : size - pattern_left;
      run_done[l] = !fits || fills;
      run_overrun[l] = !fits;
      run_pos[l] = run_done[l] ? 2'd0 : advance_group(
          slice_pos, LNL_LOG2_W'((l < LENGTHS_W) ? l : LNL_LOG2_LEN_MAX), clusters_per_slice);
    end
  end

  // Room counts the command waiting in the stage
  logic stage_push;
  logic cmd_room;
  logic can_act;

  assign cmd_room = ({1'b0, cmd_count} + (LNL_CMD_CNT_W + 1)'(stage_push)) <
      (LNL_CMD_CNT_W + 1)'(CMD_DEPTH);
  assign can_act = !session.stop && !session.start && !error_valid;

  // Decoder request
  always_comb begin
    dec.op = LNL_DEC_NONE;
    dec.go = 1'b0;
    case (state)
      ST_HEADER: begin
        dec.op = LNL_DEC_RAW32;
        dec.go = can_act && (rec_count < REC_DEPTH) && cmd_room;
      end
      ST_MASK: begin
        dec.op = LNL_DEC_RAW64;
        dec.go = can_act;
      end
      ST_STEP: begin
        dec.op = LNL_DEC_STEP;
        dec.go = can_act;
      end
      ST_EXPECT: begin
        dec.op = LNL_DEC_RAW32;
        dec.go = can_act && (expect_count < EXPECT_DEPTH);
      end
      default: begin
        dec.op = LNL_DEC_NONE;
        dec.go = 1'b0;
      end
    endcase
  end

  assign dec.mode = mode;
  assign dec.blocks_left = (mode == LNL_MODE_BLOCK) ? blocks_left : cluster_blocks;
  assign dec.room = cmd_room;

  // Actions
  logic fire;
  logic fire_header;
  logic fire_mask;
  logic fire_continue;
  logic fire_row;
  logic fire_expect;
  logic invalid_row;

  assign fire = dec.go && dec.take;
  assign fire_header = fire && (state == ST_HEADER);
  assign fire_mask = fire && (state == ST_MASK);
  assign fire_continue = can_act && (state == ST_CONTINUE) && cmd_room;
  assign fire_row = fire && (state == ST_STEP);
  assign fire_expect = fire && (state == ST_EXPECT);
  assign invalid_row = dec.go && (state == ST_STEP) && dec.invalid;

  // Row outcome
  logic row_failed;
  logic row_group;
  logic row_literal;
  logic row_cell_only;
  logic [LNL_BLOCK_CNT_W-1:0] row_blocks_left;

  assign row_failed = (mode == LNL_MODE_BLOCK) || ((mode == LNL_MODE_CELL) && dec.fail_cluster);
  assign row_group = fire_row && dec.complete && !row_failed;
  assign row_literal = fire_row && dec.complete && row_failed;
  assign row_cell_only = fire_row && (mode == LNL_MODE_CELL) && !dec.complete && !dec.fail_cluster;
  assign row_blocks_left = dec.blocks_left - LNL_BLOCK_CNT_W'(dec.blocks_taken);

  // Header check
  lnl_header_t header;
  logic header_valid;
  logic profile_fault;

  assign header = lnl_header_t'(dec.raw[LNL_HEADER_BITS-1:0]);
  assign header_valid = (header.check == lnl_header_check(
      dec.raw[HEADER_BODY_W-1:0]
  )) && (header.reserved == '0) && (header.seq == seq_expected);
  assign profile_fault = header.swap && !prof.swap_ok;
  assign header_accept = fire_header && header_valid && !profile_fault;
  assign prof.swap_req = fire_header && header_valid && header.swap;

  // Continuation of a split group
  logic continue_fits;
  logic [LNL_GROUP_W-1:0] continue_count;

  assign continue_fits  = (group_left < pattern_clusters);
  assign continue_count = continue_fits ? group_left : LNL_GROUP_W'(pattern_clusters);

  // Completed commands and the pattern end
  logic complete;
  logic pattern_done;
  logic group_overrun;

  assign complete = header_accept || fire_continue || row_group || row_literal;

  always_comb begin
    pattern_done  = 1'b0;
    group_overrun = 1'b0;
    if (fire_continue) begin
      pattern_done  = !continue_fits;
      group_overrun = (group_left != LNL_GROUP_W'(pattern_clusters)) && !continue_fits;
    end
    if (row_group) begin
      pattern_done  = run_done[dec.length_log2];
      group_overrun = run_overrun[dec.length_log2];
    end
    if (row_literal) begin
      pattern_done = (pattern_left == CLUSTERS_W'(1));
    end
  end

  // Records
  logic [LNL_CHAINS-1:0] header_mask;

  always_comb begin
    case (header.mask_mode)
      LNL_MASK_REUSE: header_mask = new_mask;
      LNL_MASK_STATIC: header_mask = static_mask;
      default: header_mask = '0;
    endcase
  end

  assign rec_push = (header_accept && (header.mask_mode != LNL_MASK_NEW)) ||
      (fire_mask && (mask_word == 2'(LNL_MASK_READS - 1)));

  always_comb begin
    if (fire_mask) begin
      rec_data = make_record(header_current, pattern_current, {dec.raw, new_mask[MASK_HELD_W-1:0]});
    end else begin
      rec_data = make_record(header, pattern_next, header_mask);
    end
  end

  // Errors
  logic       framing_error;
  logic       overrun_error;
  logic       error_detect;
  lnl_error_e error_detect_code;

  assign overrun_error = group_overrun && header_current.last;
  assign framing_error = invalid_row || (fire_header && !header_valid) || overrun_error;

  always_comb begin
    error_detect = 1'b0;
    error_detect_code = LNL_ERR_NONE;
    if (framing_error) begin
      error_detect = 1'b1;
      error_detect_code = LNL_ERR_FRAMING;
    end else if (fire_header && profile_fault) begin
      error_detect = 1'b1;
      error_detect_code = LNL_ERR_PROFILE;
    end
  end

  // The held error blocks every action through can_act, so no error can be
  // detected in its cycle and the flag is high for exactly one cycle
  always_ff @(posedge clk) begin
    if (rst || session.start) begin
      error_valid <= 1'b0;
      error_code  <= LNL_ERR_NONE;
    end else begin
      error_valid <= error_detect;
      error_code  <= error_detect_code;
    end
  end

  // After the pattern's last cluster
  state_e after_pattern;

  always_comb begin
    if (header_current.compare) begin
      after_pattern = ST_EXPECT;
    end else if (header_current.last) begin
      after_pattern = ST_IDLE;
    end else begin
      after_pattern = ST_HEADER;
    end
  end

  // Control state
  always_ff @(posedge clk) begin
    if (rst) begin
      state <= ST_IDLE;
      mode <= LNL_MODE_CELL;
      blocks_left <= '0;
      block_index <= '0;
      seq_expected <= '0;
      pattern_next <= '0;
      pattern_current <= '0;
      header_current <= '0;
      new_mask <= '0;
      mask_word <= '0;
      placed <= '0;
      slice_pos <= '0;
      cell_index <= '0;
      group_left <= '0;
      expect_left <= '0;
      passes_left <= '0;
    end else if (session.start) begin
      state <= ST_HEADER;
      mode <= LNL_MODE_CELL;
      seq_expected <= '0;
      pattern_next <= session.lbist_patterns;
      new_mask <= '0;
      group_left <= '0;
    end else begin
      if (header_accept) begin
        seq_expected <= seq_expected + 8'd1;
        pattern_next <= pattern_next + 16'd1;
        pattern_current <= pattern_next;
        header_current <= header;
        placed <= '0;
        slice_pos <= '0;
        mask_word <= '0;
        if (header.mask_mode == LNL_MASK_NEW) begin
          state <= ST_MASK;
        end else if (group_left != '0) begin
          state <= ST_CONTINUE;
        end else begin
          state <= ST_STEP;
        end
      end

      if (fire_mask) begin
        new_mask[mask_word*LNL_WINDOW_VIEW+:LNL_WINDOW_VIEW] <= dec.raw;
        mask_word <= mask_word + 2'd1;
        if (mask_word == 2'(LNL_MASK_READS - 1)) begin
          state <= (group_left != '0) ? ST_CONTINUE : ST_STEP;
        end
      end

      if (fire_continue) begin
        group_left <= group_left - continue_count;
        placed <= placed + CLUSTERS_W'(continue_count);
        slice_pos <= continue_fits ? mod_clusters(group_left, clusters_per_slice) : 2'd0;
        state <= continue_fits ? ST_STEP : after_pattern;
      end

      // A row that leaves a step unfinished
      if (row_cell_only) begin
        cell_index <= dec.index[0];
        mode <= LNL_MODE_LENGTH;
      end

      if (fire_row && row_failed && !dec.complete) begin
        mode <= LNL_MODE_BLOCK;
        blocks_left <= row_blocks_left;
        block_index <= (mode == LNL_MODE_BLOCK) ? block_index + LNL_BLOCK_IDX_W'(dec.blocks_taken) :
            LNL_BLOCK_IDX_W'(dec.blocks_taken);
      end

      // A row that completes a step
      if (row_group) begin
        mode <= LNL_MODE_CELL;
        group_left <= run_left[dec.length_log2];
        placed <= run_placed[dec.length_log2];
        slice_pos <= run_pos[dec.length_log2];
        state <= pattern_done ? after_pattern : ST_STEP;
      end

      if (row_literal) begin
        mode <= LNL_MODE_CELL;
        placed <= placed + CLUSTERS_W'(1);
        slice_pos <= at_last_pos ? 2'd0 : slice_pos + 2'd1;
        state <= pattern_done ? after_pattern : ST_STEP;
      end

      if (complete && pattern_done && header_current.compare) begin
        expect_left <= geometry.chain_length;
      end

      // A diagnosis pattern reads L words once per pass. The pass count is
      // loaded in every cycle outside the expect state, from registers only,
      // to keep it off the row's pattern-end decode.
      if (state != ST_EXPECT) begin
        passes_left <= extra_passes;
      end

      if (fire_expect) begin
        expect_left <= expect_left - 1'b1;
        if (expect_left == LNL_CHAIN_LEN_W'(1)) begin
          if (passes_left != '0) begin
            expect_left <= geometry.chain_length;
            passes_left <= passes_left - 1'b1;
          end else begin
            state <= header_current.last ? ST_IDLE : ST_HEADER;
          end
        end
      end

      // Parked on the registered error, which keeps the late error decode
      // off the state enables
      if (session.stop || error_valid) begin
        state <= ST_IDLE;
      end
    end
  end

  // Command stage. A row is held here for one cycle, and the cell entry,
  // dictionary bytes and command are formed from it in the next, outside the
  // pointer loop.
  logic                                                  stage_blocks_valid;
  lnl_stage_kind_e                                       stage_kind;
  logic            [LNL_GROUP_W-1:0]                     stage_count;
  logic            [LNL_INDEX_W-1:0]                     stage_cell_index;
  logic            [      SLOTS-1:0]                     stage_block_slot;
  logic            [ POSITION_W-1:0]                     stage_block_base;
  logic            [      SLOTS-1:0][   LNL_INDEX_W-1:0] stage_index;
  logic            [      SLOTS-1:0]                     stage_fail_block;
  logic            [      SLOTS-1:0][LNL_BLOCK_BITS-1:0] stage_raw_block;
  logic                                                  stage_short;

  logic            [      SLOTS-1:0]                     row_block_slot;

  always_comb begin
    row_block_slot = '0;
    if (fire_row && row_failed) begin
      row_block_slot = dec.taken;
      if (mode == LNL_MODE_CELL) begin
        row_block_slot[0] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || session.start) begin
      stage_push <= 1'b0;
      stage_blocks_valid <= 1'b0;
      stage_kind <= LNL_STAGE_PATTERN;
    end else begin
      stage_push <= complete;
      stage_blocks_valid <= (row_block_slot != '0);
      if (header_accept) begin
        stage_kind <= LNL_STAGE_PATTERN;
      end else if (fire_continue) begin
        stage_kind <= LNL_STAGE_CONTINUE;
      end else if (row_group) begin
        stage_kind <= LNL_STAGE_GROUP;
      end else begin
        stage_kind <= LNL_STAGE_LITERAL;
      end
    end
  end

  always_ff @(posedge clk) begin
    stage_count <= fire_continue ? continue_count : LNL_GROUP_W'(run_clusters[dec.length_log2]);
    stage_cell_index <= (mode == LNL_MODE_LENGTH) ? cell_index : dec.index[0];
    stage_block_slot <= row_block_slot;
    // Slot k holds block base + k; in a fail-cluster row slot 1 is block 0
    stage_block_base <= (mode == LNL_MODE_BLOCK) ? block_index : '1;
    stage_index <= dec.index;
    stage_fail_block <= dec.fail_block;
    stage_raw_block <= dec.raw_block;
    stage_short <= at_last_pos;
  end

  // The group command of an overrun completes in the error cycle, so it is
  // dropped here with the rest of the pushes behind the held error
  assign stage.push = stage_push && !error_valid;
  assign stage.blocks_valid = stage_blocks_valid;
  assign stage.kind = stage_kind;
  assign stage.count = stage_count;
  assign stage.cell_index = stage_cell_index;
  assign stage.block_slot = stage_block_slot;
  assign stage.block_base = stage_block_base;
  assign stage.index = stage_index;
  assign stage.fail_block = stage_fail_block;
  assign stage.raw_block = stage_raw_block;
  assign stage.short_cluster = stage_short;

  // Expect words go straight to their queue
  assign expect_push = fire_expect;
  assign expect_data = dec.raw[LNL_EXPECT_BITS-1:0];

  // Queue room. The queues ignore a push when full and a pop when empty, and
  // these counts follow the same rule, so they equal the queues' own counts.
  logic cmd_in;
  logic cmd_out;
  logic rec_in;
  logic rec_out;
  logic expect_in;
  logic expect_out;

  assign cmd_in = stage.push && (cmd_count != CMD_DEPTH);
  assign cmd_out = cmd_pop && (cmd_count != '0);
  assign rec_in = rec_push && (rec_count != REC_DEPTH);
  assign rec_out = rec_pop && (rec_count != '0);
  assign expect_in = expect_push && (expect_count != EXPECT_DEPTH);
  assign expect_out = expect_pop && (expect_count != '0);

  always_ff @(posedge clk) begin
    if (rst || session.start) begin
      cmd_count <= '0;
      rec_count <= '0;
      expect_count <= '0;
    end else begin
      cmd_count <= cmd_count + LNL_CMD_CNT_W'(cmd_in) - LNL_CMD_CNT_W'(cmd_out);
      rec_count <= rec_count + LNL_REC_CNT_W'(rec_in) - LNL_REC_CNT_W'(rec_out);
      expect_count <= expect_count + LNL_EXPECT_CNT_W'(expect_in) - LNL_EXPECT_CNT_W'(expect_out);
    end
  end

endmodule
