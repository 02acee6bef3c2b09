// Codeword conservation from the Huffman decoder through the decode
// controller, command formation and queues into the slice assembler, and the
// clusters it places with their held blocks, for any window and any accepted
// profile with codewords of at most MAX_LENGTH bits
module lnl_decode_chain_formal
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
    input logic          [                 7:0]                      tracked_command,
    input logic          [       LNL_CODES-1:0][ LNL_BLOCK_BITS-1:0] dict_in,
    input lnl_geometry_t                                             geometry_in,
    input lnl_cfg_t                                                  cfg,
    input logic                                                      slice_take,
    input logic                                                      rec_pop,
    input logic                                                      expect_pop
);

  localparam int unsigned TallyW = 8;

  lnl_session_if session ();
  lnl_dec_if dec ();
  lnl_profile_if prof ();
  lnl_cmd_if cmd ();
  lnl_record_if rec ();
  lnl_expect_if expect_q ();
  lnl_slice_if slice ();

  // Decoder, controller and command former, then the queues and the
  // assembler connected as in the core
  logic                                 started;
  logic                                 error_valid;
  logic                                 cmd_push;
  lnl_cmd_t                             cmd_data;
  logic                                 literal_push;
  logic          [LNL_CLUSTER_BITS-1:0] literal_data;
  logic                                 rec_push;
  lnl_record_t                          rec_data;
  logic                                 header_accept;
  logic                                 expect_push;
  logic          [ LNL_EXPECT_BITS-1:0] expect_data;
  logic          [   LNL_CMD_CNT_W-1:0] cmd_count;
  logic          [   LNL_REC_CNT_W-1:0] rec_count;
  logic          [LNL_EXPECT_CNT_W-1:0] expect_count;
  logic          [   LNL_CMD_CNT_W-1:0] queue_cmd_count;
  logic          [   LNL_REC_CNT_W-1:0] queue_rec_count;
  logic          [LNL_EXPECT_CNT_W-1:0] queue_expect_count;
  lnl_geometry_t                        geometry;

  assign slice.take   = slice_take;
  assign rec.pop      = rec_pop;
  assign expect_q.pop = expect_pop;
  assign geometry     = prof.active.geometry;

  lnl_decode_front_formal #(
      .MAX_LENGTH(MAX_LENGTH)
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
      .static_mask         (cfg.static_mask),
      .cmd_pop             (cmd.pop),
      .rec_pop             (rec.pop),
      .expect_pop          (expect_q.pop),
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

  lnl_decode_queues u_queues (
      .clk            (clk),
      .rst            (rst),
      .clear          (session.start),
      .cmd_push       (cmd_push),
      .cmd_data       (cmd_data),
      .literal_push   (literal_push),
      .literal_data   (literal_data),
      .cmd_count      (queue_cmd_count),
      .rec_push       (rec_push),
      .rec_data       (rec_data),
      .rec_count      (queue_rec_count),
      .expect_push    (expect_push),
      .expect_data    (expect_data),
      .expect_count   (queue_expect_count),
      .header_accept  (header_accept),
      .active_geometry(geometry),
      .cmd            (cmd.producer),
      .rec            (rec.producer),
      .expect_q       (expect_q.producer)
  );

  lnl_slice_assembler u_assembler (
      .clk    (clk),
      .rst    (rst),
      .session(session.unit),
      .cfg    (cfg),
      .cmd    (cmd.consumer),
      .slice  (slice.producer)
  );

  // Takers pop only what is offered
  always_comb begin
    assume (!slice_take || slice.valid);
    assume (!rec_pop || rec.valid);
    assume (!expect_pop || expect_q.valid);
  end
  // What the decoder takes in a row
  logic step;
  logic length_taken;
  logic cell_taken;
  logic fail_taken;
  logic literal_done;

  assign step = dec.go && (dec.op == LNL_DEC_STEP);
  assign fail_taken = step && (dec.mode == LNL_MODE_CELL) && dec.taken[0] && dec.fail_cluster;
  assign cell_taken = step && (dec.mode == LNL_MODE_CELL) && dec.taken[0] && !dec.fail_cluster;
  assign length_taken = step && (((dec.mode == LNL_MODE_LENGTH) && dec.taken[0])
      || ((dec.mode == LNL_MODE_CELL) && !dec.fail_cluster && dec.taken[1]));
  assign literal_done = step && dec.complete && ((dec.mode == LNL_MODE_BLOCK) || dec.fail_cluster);

  // Tallies since the start
  logic [TallyW-1:0] cells_taken;
  logic [TallyW-1:0] lengths_taken;
  logic [TallyW-1:0] fails_taken;
  logic [TallyW-1:0] literals_done;
  logic [TallyW-1:0] blocks_taken;
  logic [TallyW-1:0] blocks_owed;
  logic [TallyW-1:0] other_commands;
  logic [TallyW-1:0] completed;
  logic [TallyW-1:0] completed_q;
  logic [TallyW-1:0] dropped;
  logic              overrun_q;
  logic [TallyW-1:0] popped;

  assign completed = lengths_taken + literals_done + other_commands;

  always_ff @(posedge clk) begin
    if (rst || session.start) begin
      cells_taken    <= '0;
      lengths_taken  <= '0;
      fails_taken    <= '0;
      literals_done  <= '0;
      blocks_taken   <= '0;
      blocks_owed    <= '0;
      other_commands <= '0;
      completed_q    <= '0;
      dropped        <= '0;
      overrun_q      <= 1'b0;
      popped         <= '0;
    end else begin
      cells_taken <= cells_taken + TallyW'(cell_taken);
      lengths_taken <= lengths_taken + TallyW'(length_taken);
      fails_taken <= fails_taken + TallyW'(fail_taken);
      literals_done <= literals_done + TallyW'(literal_done);
      blocks_taken <= blocks_taken + (step && dec.take ? TallyW'(dec.blocks_taken) : '0);
      // Each failed cluster owes the blocks of its width from its fail-cluster codeword
      blocks_owed <= blocks_owed + (fail_taken ? TallyW'(dec.blocks_left) : '0);
      other_commands <= other_commands + TallyW'(header_accept) +
          TallyW'(u_front.u_controller.fire_continue);
      completed_q <= completed;
      // The group command of an overrun meets the held error and is dropped
      dropped <= dropped + TallyW'(u_front.u_controller.stage_push && error_valid);
      overrun_q <= u_front.u_controller.overrun_error;
      popped <= popped + TallyW'(cmd.pop);
    end
  end

  // Pattern position of the next cluster, from the group lengths taken
  localparam int unsigned PlacedW = LNL_PATTERN_CLUSTERS_W + 1;

  logic [                2:0] slice_clusters;
  logic [        PlacedW-1:0] pattern_total;
  logic [        PlacedW-1:0] placed;
  logic [        PlacedW-1:0] carried;
  logic [        PlacedW-1:0] group_size;
  logic [        PlacedW-1:0] pattern_room;
  logic [        PlacedW-1:0] position;
  logic [                6:0] width;
  logic [LNL_BLOCK_CNT_W-1:0] width_blocks;

  assign slice_clusters = 3'((geometry.chain_count + 9'd63) >> 6);
  assign pattern_total = PlacedW'(geometry.chain_length) * PlacedW'(slice_clusters);
  assign group_size = PlacedW'(1) << dec.length_log2;
  assign pattern_room = pattern_total - placed;
  assign position = placed % PlacedW'(slice_clusters);
  assign width = (position == PlacedW'(slice_clusters - 3'd1)) ?
      7'(geometry.chain_count - 9'(64 * (slice_clusters - 3'd1))) : 7'd64;
  assign width_blocks = LNL_BLOCK_CNT_W'((width + 7'd7) >> 3);

  always_ff @(posedge clk) begin
    if (rst || session.start) begin
      placed  <= '0;
      carried <= '0;
    end else if (header_accept) begin
      placed <= '0;
    end else if (u_front.u_controller.fire_continue) begin
      placed  <= (carried < pattern_total) ? carried : pattern_total;
      carried <= (carried < pattern_total) ? '0 : carried - pattern_total;
    end else if (length_taken) begin
      placed  <= (group_size < pattern_room) ? placed + group_size : pattern_total;
      carried <= (group_size < pattern_room) ? '0 : group_size - pattern_room;
    end else if (literal_done) begin
      placed <= placed + 1'b1;
    end
  end

  // Held blocks from the command former to the assembler's merge. The
  // decode account proof ties each command's block mask to its codewords, and
  // here we follow one command, chosen freely at reset by its number since
  // the start, from its push to its placements.
  localparam int unsigned Blocks = LNL_BLOCKS_PER_CLUSTER;

  logic [TallyW-1:0] tracked;
  logic [TallyW-1:0] pushed;
  logic              tracked_in;
  logic [Blocks-1:0] tracked_mask;
  logic              tracked_head;

  always_ff @(posedge clk) begin
    if (rst) begin
      tracked <= tracked_command;
    end
    if (rst || session.start) begin
      pushed     <= '0;
      tracked_in <= 1'b0;
    end else if (cmd_push) begin
      pushed <= pushed + 1'b1;
      if (pushed == tracked) begin
        tracked_in   <= 1'b1;
        tracked_mask <= cmd_data.block_mask;
      end
    end
  end

  assign tracked_head = tracked_in && cmd.valid && (popped == tracked);

  // Expected placement: the generated bits or the head's literal, with the
  // head's held blocks from a model of the last-slice register. The merge
  // proof checks the generator and the register writes on their own, so the
  // model here is written from the placed clusters to keep the depth cheap.
  logic                        place;
  logic [LNL_CLUSTER_BITS-1:0] held;
  logic [LNL_CLUSTER_BITS-1:0] in_cluster;
  logic [LNL_CLUSTER_BITS-1:0] expected_cluster;
  logic [          Blocks-1:0] merge_mask;
  logic [                 2:0] slice_position;
  logic [                 9:0] cluster_width;
  logic [      LNL_CHAINS-1:0] last_slice;

  assign place = u_assembler.place;
  assign merge_mask = u_assembler.merge_mask;
  assign held = last_slice[64*slice_position+:64];
  assign cluster_width = 10'(geometry.chain_count) - 10'(64 * slice_position);

  always_comb begin
    for (int j = 0; j < LNL_CLUSTER_BITS; j++) begin
      in_cluster[j] = (cluster_width >= 10'd64) || (10'(j) < cluster_width);
      expected_cluster[j] = (merge_mask[j/8] ? held[j] : u_assembler.generated[j]) && in_cluster[j];
    end
  end

  always_ff @(posedge clk) begin
    if (rst || session.start) begin
      slice_position <= '0;
      last_slice     <= '0;
    end else if (place) begin
      slice_position <= (slice_position + 3'd1 == slice_clusters) ? '0 : slice_position + 3'd1;
      for (int j = 0; j < LNL_CLUSTER_BITS; j++) begin
        if (in_cluster[j]) begin
          last_slice[64*slice_position+j] <= u_assembler.cluster[j];
        end
      end
    end
  end

  logic in_length;
  logic in_block;

  assign in_length = (u_front.u_controller.mode == LNL_MODE_LENGTH);
  assign in_block  = (u_front.u_controller.mode == LNL_MODE_BLOCK);

  always_comb begin
    if (started && !rst && !session.start) begin
      // Every non-failed Cell codeword gets exactly one Length codeword
      a_cell_length : assert (cells_taken - lengths_taken == TallyW'(in_length));
      // Every failed cluster completes exactly one literal
      a_fail_literal : assert (fails_taken - literals_done == TallyW'(in_block));
      // Failed clusters take exactly the blocks their widths need
      a_blocks_closed : assert (in_block || (blocks_taken == blocks_owed));
      a_blocks_open :
      assert (!in_block || (blocks_taken == blocks_owed - TallyW'(u_front.u_controller.blocks_left)));
      // A failed cluster is owed the blocks of its own width
      a_cluster_width : assert (!fail_taken || (dec.blocks_left == width_blocks));
      // Every completed command is in the command FIFO two cycles later, or
      // popped, or dropped after an overrun
      a_commands : assert (TallyW'(queue_cmd_count) + popped + dropped == completed_q);
      a_dropped_overrun : assert (!(u_front.u_controller.stage_push && error_valid) || overrun_q);
      // The controller's own room counts equal the queues' counts
      a_room_counts :
      assert ((cmd_count == queue_cmd_count) && (rec_count == queue_rec_count)
          && (expect_count == queue_expect_count));

      // Held blocks travel with their commands into the assembler, which
      // places them from its last-slice register
      a_held_mask : assert (!(place && tracked_head) || (merge_mask == tracked_mask));
      a_placed : assert (!place || (u_assembler.cluster == expected_cluster));
      a_last_slice : assert (u_assembler.last_slice == last_slice);
      a_slice_position : assert (3'(u_assembler.fill_index) == slice_position);

      // The depth reaches groups, failed clusters over two rows, and pops
      c_group : cover (length_taken && (dec.mode == LNL_MODE_CELL));
      c_literal_one_row : cover (literal_done && fail_taken);
      c_literal_two_rows : cover (literal_done && (dec.mode == LNL_MODE_BLOCK));
      c_second_pattern : cover (header_accept && (other_commands != '0));
      c_popped : cover ((popped > TallyW'(2)) && (literals_done != '0));
      c_hold_group :
      cover (place && tracked_head && (cmd.cmd.kind == LNL_CMD_GROUP) && (tracked_mask == '1));
      c_hold_block :
      cover (place && tracked_head && (cmd.cmd.kind == LNL_CMD_LITERAL) && (tracked_mask != '0));
      c_held_bits : cover (place && (merge_mask != '0) && (held != '0));
    end
  end

endmodule
