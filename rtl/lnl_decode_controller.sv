// Decode controller: steps the Huffman decoder through headers, masks, cell,
// length and block codewords and expect words, at most one action a cycle, and
// turns them into pattern, group and literal commands, pattern records and
// expect words. Each action is chosen from registered state and queue counts at
// the start of the cycle and happens when the decoder reports a take. We track
// the clusters left in the pattern and the position within the slice, so a
// failed cluster gets exactly as many Block codewords as its width needs.
module lnl_decode_controller
  import lnl_pkg::*;
(
    input logic clk,
    input logic rst,

    lnl_session_if.unit session,
    // The configuration bus is shared, and we read only the static mask
    /* verilator lint_off UNUSEDSIGNAL */
    input lnl_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    lnl_dec_if.controller  dec,
    lnl_profile_if.user    prof,
    lnl_cmd_if.producer    cmd,
    lnl_record_if.producer rec,
    lnl_expect_if.producer expect_q,

    output logic       error_valid,
    output lnl_error_e error_code
);

  localparam int unsigned ClustersW = LNL_PATTERN_CLUSTERS_W;
  localparam int unsigned LengthsW = LNL_LOG2_LEN_MAX + 1;
  localparam int unsigned ClusterLsbW = $clog2(LNL_CLUSTER_BITS);
  localparam int unsigned HeaderBodyW = LNL_HEADER_BITS - 4;
  localparam int unsigned MaskHeldW = LNL_CHAINS - LNL_WINDOW_VIEW;
  localparam logic [LNL_CMD_CNT_W-1:0] CmdDepth = LNL_CMD_CNT_W'(LNL_CMD_DEPTH);
  localparam logic [LNL_REC_CNT_W-1:0] RecDepth = LNL_REC_CNT_W'(LNL_REC_DEPTH);
  localparam logic [LNL_EXPECT_CNT_W-1:0] ExpectDepth = LNL_EXPECT_CNT_W'(LNL_EXPECT_DEPTH);
  localparam logic [LNL_BLOCK_IDX_W-1:0] FullLastBlock = LNL_BLOCK_IDX_W'(LNL_BLOCKS_PER_CLUSTER - 1);

  typedef enum logic [2:0] {
    ST_IDLE     = 3'd0,
    ST_HEADER   = 3'd1,
    ST_MASK     = 3'd2,
    ST_CONTINUE = 3'd3,
    ST_CELL     = 3'd4,
    ST_LENGTH   = 3'd5,
    ST_BLOCK    = 3'd6,
    ST_EXPECT   = 3'd7
  } state_e;

  // Clusters of a slice, 1 to 4, and small modulo helpers
  function automatic logic [2:0] slice_clusters(logic [LNL_CHAIN_COUNT_W-1:0] chain_count);
    return 3'(chain_count[LNL_CHAIN_COUNT_W-1:ClusterLsbW]) +
        3'(chain_count[ClusterLsbW-1:0] != '0);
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
  function automatic logic [1:0] mod3(logic [ClustersW-1:0] value);
    logic [4:0] digits;
    digits = 5'(value[12]);
    for (int d = 0; d < 6; d++) begin
      digits += 5'(value[2*d+:2]);
    end
    return mod3_small(digits);
  endfunction

  function automatic logic [1:0] mod_clusters(logic [ClustersW-1:0] value, logic [2:0] k);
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
    record.pattern = pattern;
    record.seq = header.seq;
    record.capture_code = header.capture_code;
    record.compare = header.compare;
    record.last = header.last;
    record.lbist = 1'b0;
    record.mask = mask;
    return record;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  state_e state;
  logic [7:0] seq_expected;
  logic [15:0] pattern_next;
  logic [15:0] pattern_current;
  lnl_header_t header_current;
  logic [LNL_CHAINS-1:0] new_mask;
  logic [1:0] mask_word;
  logic [ClustersW-1:0] placed;
  logic [1:0] slice_pos;
  logic [LNL_INDEX_W-1:0] cell_index;
  lnl_cell_t group_cell;
  logic [LNL_GROUP_W-1:0] group_left;
  logic [LNL_BLOCK_IDX_W-1:0] block_index;
  logic [LNL_CLUSTER_BITS-1:0] literal_bits;
  logic [LNL_CHAIN_LEN_W-1:0] expect_left;

  logic [LNL_CMD_CNT_W-1:0] cmd_count;
  logic [LNL_REC_CNT_W-1:0] rec_count;
  logic [LNL_EXPECT_CNT_W-1:0] expect_count;

  // Pattern geometry, valid from the cycle after the header
  lnl_geometry_t geometry;
  logic [2:0] clusters_per_slice;
  logic [1:0] last_pos;
  logic [ClustersW-1:0] pattern_clusters;
  logic [ClustersW-1:0] pattern_left;
  logic at_last_pos;
  logic [6:0] last_width;
  logic [LNL_BLOCK_IDX_W-1:0] last_block;
  logic [LNL_CLUSTER_BITS-1:0] keep_bits;

  assign geometry = prof.active.geometry;
  assign clusters_per_slice = slice_clusters(geometry.chain_count);
  assign last_pos = 2'(clusters_per_slice - 3'd1);

  always_comb begin
    case (clusters_per_slice)
      3'd2: pattern_clusters = ClustersW'({geometry.chain_length, 1'b0});
      3'd3:
      pattern_clusters = ClustersW'({geometry.chain_length, 1'b0}) + ClustersW'(geometry.chain_length);
      3'd4: pattern_clusters = ClustersW'({geometry.chain_length, 2'b00});
      default: pattern_clusters = ClustersW'(geometry.chain_length);
    endcase
  end

  assign pattern_left = pattern_clusters - placed;

  // Failed cluster width
  assign at_last_pos = (slice_pos == last_pos);
  assign last_width = {
    geometry.chain_count[ClusterLsbW-1:0] == '0, geometry.chain_count[ClusterLsbW-1:0]
  };
  assign last_block = at_last_pos ? 3'((last_width - 7'd1) >> 3) : FullLastBlock;

  always_comb begin
    for (int i = 0; i < LNL_CLUSTER_BITS; i++) begin
      keep_bits[i] = !at_last_pos || (7'(i) < last_width);
    end
  end

  // Outcome of a Length codeword for every group length, from registered state
  // only. The codeword index arrives late in the cycle, so after it we only
  // look up its length and select one of these.
  localparam int unsigned Lengths = 1 << LNL_LOG2_W;

  logic [Lengths-1:0][ClustersW-1:0] run_clusters;
  logic [Lengths-1:0][ClustersW-1:0] run_placed;
  logic [Lengths-1:0][LNL_GROUP_W-1:0] run_left;
  logic [Lengths-1:0][1:0] run_pos;
  logic [Lengths-1:0] run_done;
  logic [Lengths-1:0] run_overrun;

  always_comb begin
    for (int l = 0; l < Lengths; l++) begin
      logic [ClustersW-1:0] size;
      logic fits;
      logic fills;
      size = ClustersW'(1) << ((l < LengthsW) ? l : LNL_LOG2_LEN_MAX);
      fits = (pattern_left >= size);
      fills = (pattern_left == size);
      run_clusters[l] = fits ? size : pattern_left;
      run_placed[l] = placed + run_clusters[l];
      run_left[l] = fits ? '0 : size - pattern_left;
      run_done[l] = !fits || fills;
      run_overrun[l] = !fits;
      run_pos[l] = run_done[l] ? 2'd0 : advance_group(
          slice_pos, LNL_LOG2_W'((l < LengthsW) ? l : LNL_LOG2_LEN_MAX), clusters_per_slice);
    end
  end

  // Action choice
  logic can_act;
  logic want_header;
  logic want_continue;
  logic want_length;
  logic want_block;
  logic want_expect;
  logic cmd_room;
  logic last_block_now;

  assign can_act = !session.stop && !session.start;
  assign cmd_room = (cmd_count < CmdDepth);
  assign last_block_now = (block_index == last_block);
  assign want_header = (rec_count < RecDepth) && cmd_room;
  assign want_continue = cmd_room;
  assign want_length = cmd_room;
  assign want_block = !last_block_now || cmd_room;
  assign want_expect = (expect_count < ExpectDepth);

  always_comb begin
    dec.op = LNL_DEC_NONE;
    dec.go = 1'b0;
    case (state)
      ST_HEADER: begin
        dec.op = LNL_DEC_RAW32;
        dec.go = can_act && want_header;
      end
      ST_MASK: begin
        dec.op = LNL_DEC_RAW64;
        dec.go = can_act;
      end
      ST_CELL: begin
        dec.op = LNL_DEC_CODE;
        dec.go = can_act;
      end
      ST_LENGTH: begin
        dec.op = LNL_DEC_CODE;
        dec.go = can_act && want_length;
      end
      ST_BLOCK: begin
        dec.op = LNL_DEC_BLOCK;
        dec.go = can_act && want_block;
      end
      ST_EXPECT: begin
        dec.op = LNL_DEC_RAW32;
        dec.go = can_act && want_expect;
      end
      default: begin
        dec.op = LNL_DEC_NONE;
        dec.go = 1'b0;
      end
    endcase
  end

  logic invalid_code;
  logic fire;
  logic fire_header;
  logic fire_mask;
  logic fire_continue;
  logic fire_cell;
  logic fire_length;
  logic fire_block;
  logic fire_expect;

  assign invalid_code = dec.go && ((dec.op == LNL_DEC_CODE) || (dec.op == LNL_DEC_BLOCK)) && dec.invalid;
  assign fire = dec.go && dec.take && !invalid_code;
  assign fire_header = fire && (state == ST_HEADER);
  assign fire_mask = fire && (state == ST_MASK);
  assign fire_continue = can_act && (state == ST_CONTINUE) && want_continue;
  assign fire_cell = fire && (state == ST_CELL);
  assign fire_length = fire && (state == ST_LENGTH);
  assign fire_block = fire && (state == ST_BLOCK);
  assign fire_expect = fire && (state == ST_EXPECT);

  // Header check
  lnl_header_t header;
  logic header_valid;
  logic header_accept;
  logic profile_fault;

  assign header = lnl_header_t'(dec.raw[LNL_HEADER_BITS-1:0]);
  assign header_valid = (header.check == lnl_header_check(
      dec.raw[HeaderBodyW-1:0]
  )) && (header.reserved == '0) && (header.seq == seq_expected);
  assign profile_fault = header.swap && !prof.swap_ok;
  assign header_accept = fire_header && header_valid && !profile_fault;
  assign prof.swap_req = fire_header && header_valid && header.swap;

  // Length codeword
  logic [LNL_LOG2_W-1:0] length_log2;

  assign length_log2 = prof.active.log2_len[dec.index];

  // Continuation of a split group
  logic continue_fits;

  assign continue_fits = (group_left < pattern_clusters);

  // Block codeword
  logic [  LNL_BLOCK_BITS-1:0] block_byte;
  logic [LNL_CLUSTER_BITS-1:0] literal_full;

  assign block_byte = dec.fail_block ? dec.raw_block : prof.active.dict[dec.index];

  always_comb begin
    literal_full = literal_bits;
    literal_full[block_index*LNL_BLOCK_BITS+:LNL_BLOCK_BITS] = block_byte;
    literal_full = literal_full & keep_bits;
  end

  // Command, record and expect pushes
  logic cmd_wanted;
  logic cmd_push;
  lnl_cmd_t cmd_data;
  logic literal_push;
  logic rec_push;
  lnl_record_t rec_data;
  logic [LNL_CHAINS-1:0] header_mask;
  logic pattern_done;
  logic group_overrun;

  always_comb begin
    case (header.mask_mode)
      LNL_MASK_REUSE: header_mask = new_mask;
      LNL_MASK_STATIC: header_mask = cfg.static_mask;
      default: header_mask = '0;
    endcase
  end

  always_comb begin
    cmd_wanted = 1'b0;
    literal_push = 1'b0;
    cmd_data = '0;
    cmd_data.geometry = geometry;
    pattern_done = 1'b0;
    group_overrun = 1'b0;
    if (header_accept) begin
      cmd_wanted = 1'b1;
      cmd_data.kind = LNL_CMD_PATTERN;
    end
    if (fire_continue) begin
      cmd_wanted = 1'b1;
      cmd_data.kind = LNL_CMD_GROUP;
      cmd_data.cell_sel = group_cell;
      cmd_data.count = continue_fits ? group_left : LNL_GROUP_W'(pattern_clusters);
      pattern_done = !continue_fits;
      group_overrun = (group_left != LNL_GROUP_W'(pattern_clusters)) && !continue_fits;
    end
    if (fire_length) begin
      cmd_wanted = 1'b1;
      cmd_data.kind = LNL_CMD_GROUP;
      cmd_data.cell_sel = prof.active.cells[cell_index];
      cmd_data.count = run_clusters[length_log2];
      pattern_done = run_done[length_log2];
      group_overrun = run_overrun[length_log2];
    end
    if (fire_block && last_block_now) begin
      cmd_wanted = 1'b1;
      literal_push = 1'b1;
      cmd_data.kind = LNL_CMD_LITERAL;
      pattern_done = (pattern_left == ClustersW'(1));
    end
  end

  assign rec_push = (header_accept && (header.mask_mode != LNL_MASK_NEW)) ||
      (fire_mask && (mask_word == 2'(LNL_MASK_READS - 1)));

  always_comb begin
    if (fire_mask) begin
      rec_data = make_record(header_current, pattern_current, {dec.raw, new_mask[MaskHeldW-1:0]});
    end else begin
      rec_data = make_record(header, pattern_next, header_mask);
    end
  end

  // Errors
  logic framing_error;
  logic overrun_error;

  assign overrun_error = group_overrun && header_current.last;
  assign framing_error = invalid_code || (fire_header && !header_valid) || overrun_error;

  // A group that overruns the last pattern still pushes its part. Gating the
  // push with the overrun would put the codeword index on the FIFO write
  // enable, and the session stops in the next cycle anyway.
  assign cmd_push = cmd_wanted;

  always_comb begin
    error_valid = 1'b0;
    error_code  = LNL_ERR_NONE;
    if (framing_error) begin
      error_valid = 1'b1;
      error_code  = LNL_ERR_FRAMING;
    end else if (fire_header && profile_fault) begin
      error_valid = 1'b1;
      error_code  = LNL_ERR_PROFILE;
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

  // The push that places a pattern's last cluster
  logic pattern_end;

  assign pattern_end = cmd_push && pattern_done;

  // Control state
  always_ff @(posedge clk) begin
    if (rst) begin
      state <= ST_IDLE;
      seq_expected <= '0;
      pattern_next <= '0;
      pattern_current <= '0;
      header_current <= '0;
      new_mask <= '0;
      mask_word <= '0;
      placed <= '0;
      slice_pos <= '0;
      cell_index <= '0;
      group_cell <= '0;
      group_left <= '0;
      block_index <= '0;
      expect_left <= '0;
    end else if (session.start) begin
      state <= ST_HEADER;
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
          state <= ST_CELL;
        end
      end

      if (fire_mask) begin
        new_mask[mask_word*LNL_WINDOW_VIEW+:LNL_WINDOW_VIEW] <= dec.raw;
        mask_word <= mask_word + 2'd1;
        if (mask_word == 2'(LNL_MASK_READS - 1)) begin
          state <= (group_left != '0) ? ST_CONTINUE : ST_CELL;
        end
      end

      if (fire_continue) begin
        group_left <= group_left - cmd_data.count;
        placed <= placed + cmd_data.count;
        slice_pos <= continue_fits ? mod_clusters(group_left, clusters_per_slice) : 2'd0;
        state <= continue_fits ? ST_CELL : after_pattern;
      end

      if (fire_cell) begin
        cell_index <= dec.index;
        block_index <= '0;
        state <= dec.fail_cluster ? ST_BLOCK : ST_LENGTH;
      end

      if (fire_length) begin
        group_cell <= prof.active.cells[cell_index];
        group_left <= run_left[length_log2];
        placed <= run_placed[length_log2];
        slice_pos <= run_pos[length_log2];
        state <= pattern_done ? after_pattern : ST_CELL;
      end

      if (fire_block) begin
        block_index <= block_index + 1'b1;
        if (last_block_now) begin
          placed <= placed + ClustersW'(1);
          slice_pos <= at_last_pos ? 2'd0 : slice_pos + 2'd1;
          state <= pattern_done ? after_pattern : ST_CELL;
        end
      end

      if (pattern_end && header_current.compare) begin
        expect_left <= geometry.chain_length;
      end

      if (fire_expect) begin
        expect_left <= expect_left - 1'b1;
        if (expect_left == LNL_CHAIN_LEN_W'(1)) begin
          state <= header_current.last ? ST_IDLE : ST_HEADER;
        end
      end

      // An error only parks the state, so the late error decode drives no
      // other enable
      if (session.stop || error_valid) begin
        state <= ST_IDLE;
      end
    end
  end

  // Literal assembly, data only
  always_ff @(posedge clk) begin
    if (fire_block) begin
      literal_bits[block_index*LNL_BLOCK_BITS+:LNL_BLOCK_BITS] <= block_byte;
    end
  end

  lnl_decode_queues u_queues (
      .clk            (clk),
      .rst            (rst),
      .clear          (session.start),
      .cmd_push       (cmd_push),
      .cmd_data       (cmd_data),
      .literal_push   (literal_push),
      .literal_data   (literal_full),
      .cmd_count      (cmd_count),
      .rec_push       (rec_push),
      .rec_data       (rec_data),
      .rec_count      (rec_count),
      .expect_push    (fire_expect),
      .expect_data    (dec.raw[LNL_EXPECT_BITS-1:0]),
      .expect_count   (expect_count),
      .header_accept  (header_accept),
      .active_geometry(geometry),
      .cmd            (cmd),
      .rec            (rec),
      .expect_q       (expect_q)
  );

endmodule
