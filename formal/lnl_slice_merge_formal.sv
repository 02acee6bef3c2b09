// Block merge and last-slice register of lnl_slice_assembler against a
// harness model of the placement, in both phases
module lnl_slice_merge_formal
  import lnl_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst,
    input logic                                 start,
    input logic                                 stop,
    input logic          [                15:0] lbist_patterns,
    input lnl_geometry_t                        lbist_geometry_in,
    input lnl_cfg_t                             cfg,
    input logic                                 cmd_valid,
    input lnl_cmd_t                             cmd_head,
    input logic          [   LNL_CMD_CNT_W-1:0] cmd_count,
    input lnl_cmd_t                             cmd_next,
    input logic          [LNL_CLUSTER_BITS-1:0] literal,
    input logic                                 take
);

  localparam logic [1:0] PhaseLbist = 2'd1;
  localparam logic [1:0] PhaseStream = 2'd2;

  lnl_session_if session ();
  lnl_cmd_if cmd ();
  lnl_slice_if slice ();

  // LBIST geometry as latched at the start
  lnl_geometry_t lbist_geometry;

  always_ff @(posedge clk) begin
    if (rst) begin
      lbist_geometry.chain_count  <= LNL_CHAIN_COUNT_W'(LNL_CHAINS);
      lbist_geometry.chain_length <= LNL_CHAIN_LEN_W'(1);
    end else if (start) begin
      lbist_geometry <= lbist_geometry_in;
    end
  end

  assign session.start          = start;
  assign session.stop           = stop;
  assign session.phase          = '0;
  assign session.armed          = 1'b0;
  assign session.running        = 1'b0;
  assign session.ended          = 1'b0;
  assign session.halt           = 1'b0;
  assign session.lbist_active   = 1'b0;
  assign session.lbist_only     = 1'b0;
  assign session.lbist_patterns = lbist_patterns;
  assign session.lbist_geometry = lbist_geometry;
  assign cmd.valid              = cmd_valid;
  assign cmd.cmd                = cmd_head;
  assign cmd.literal            = literal;
  assign cmd.count              = cmd_count;
  assign cmd.next_cmd           = cmd_next;
  assign slice.take             = take;

  lnl_slice_assembler u_dut (
      .clk    (clk),
      .rst    (rst),
      .session(session.unit),
      .cfg    (cfg),
      .cmd    (cmd.consumer),
      .slice  (slice.producer)
  );

  logic                         place;
  logic [                  1:0] phase;
  logic [       LNL_LFSR_W-1:0] state;
  logic [LNL_CLUSTER_IDX_W-1:0] fill_index;
  logic                         fill_slot;
  logic                         take_slot;
  logic [                  1:0] full;

  assign place      = u_dut.place;
  assign phase      = u_dut.phase;
  assign state      = u_dut.prpg_state;
  assign fill_index = u_dut.fill_index;
  assign fill_slot  = u_dut.fill_slot;
  assign take_slot  = u_dut.take_slot;
  assign full       = u_dut.full;

  // Reset first
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Stream geometry from the last pattern command
  logic [LNL_CHAIN_COUNT_W-1:0] stream_count;
  logic [LNL_CHAIN_COUNT_W-1:0] chain_count;
  logic [                  2:0] clusters;

  always_ff @(posedge clk) begin
    if (rst) begin
      stream_count <= LNL_CHAIN_COUNT_W'(LNL_CHAINS);
    end else if (!start && !stop && (phase == PhaseStream) && !full[fill_slot] && cmd_valid
        && (cmd_head.kind == LNL_CMD_PATTERN)) begin
      stream_count <= cmd_head.geometry.chain_count;
    end
  end

  assign chain_count = (phase == PhaseLbist) ? lbist_geometry.chain_count : stream_count;
  assign clusters    = 3'((chain_count + 9'd63) >> 6);

  // Slice position of the next cluster
  logic [2:0] position;

  always_ff @(posedge clk) begin
    if (rst || start) begin
      position <= '0;
    end else if (place) begin
      position <= (position + 3'd1 == clusters) ? '0 : position + 3'd1;
    end
  end

  // Commands are well formed, patterns come at slice boundaries, and the
  // sequencer takes only an offered slice
  always_comb begin
    if (!started) begin
      assume (rst);
    end
    if (start) begin
      assume ((lbist_geometry_in.chain_count != '0)
          && (lbist_geometry_in.chain_count <= LNL_CHAIN_COUNT_W'(LNL_CHAINS))
          && (lbist_geometry_in.chain_length != '0));
    end
    if (cmd_valid) begin
      assume (cmd_head.kind != lnl_cmd_kind_e'(2'd3));
      assume ((cmd_head.kind != LNL_CMD_GROUP) || (cmd_head.count != '0));
      assume ((cmd_head.kind != LNL_CMD_PATTERN) || ((position == '0)
          && (cmd_head.geometry.chain_count != '0)
          && (cmd_head.geometry.chain_count <= LNL_CHAIN_COUNT_W'(LNL_CHAINS))));
    end
    assume (!take || slice.valid);
  end

  // Expected cluster: the phase shifter output or the literal, held blocks
  // from the model of the last-slice register, zero past the width
  logic      [      LNL_CLUSTER_BITS-1:0] generated;
  lnl_cell_t                              selected_cell;
  logic                                   extra;
  logic      [LNL_BLOCKS_PER_CLUSTER-1:0] mask;
  logic      [      LNL_CLUSTER_BITS-1:0] held;
  logic      [      LNL_CLUSTER_BITS-1:0] in_cluster;
  logic      [      LNL_CLUSTER_BITS-1:0] expected;
  logic      [                       9:0] width;
  logic      [            LNL_CHAINS-1:0] model_slice;
  logic      [            LNL_CHAINS-1:0] model_slice_q;
  logic                                   lbist_q;
  logic                                   reseeded;

  assign selected_cell = (phase == PhaseLbist) ? cfg.lbist_cell : cmd_head.cell_sel;
  assign extra = state[selected_cell.tap] ^ selected_cell.inverted;
  assign width = 10'(chain_count) - 10'(64 * position);

  always_comb begin
    for (int j = 0; j < LNL_CLUSTER_BITS; j++) begin
      generated[j]  = state[j] ^ state[(7*j+13)%64] ^ state[(23*j+37)%64] ^ extra;
      in_cluster[j] = (width >= 10'd64) || (10'(j) < width);
    end
    if ((phase == PhaseStream) && (cmd_head.kind == LNL_CMD_LITERAL)) begin
      generated = literal;
    end
    for (int b = 0; b < LNL_BLOCKS_PER_CLUSTER; b++) begin
      mask[b] = (cmd_head.kind == LNL_CMD_LITERAL) ? cmd_head.block_mask[b] : cmd_head.hold;
      if (phase == PhaseLbist) begin
        mask[b] = !((cfg.lbist_hold == 2'd0) || (state[40+b]
            && ((cfg.lbist_hold == 2'd1) || (state[48+b]
            && ((cfg.lbist_hold == 2'd2) || state[56+b])))));
      end
    end
    held = model_slice[64*position+:64];
    for (int j = 0; j < LNL_CLUSTER_BITS; j++) begin
      expected[j] = (mask[j/8] ? held[j] : generated[j]) && in_cluster[j];
    end
  end

  // The model register. The placement that ends the LBIST phase is the
  // reseed, whose clear shows as the phase change in the next cycle.
  always_ff @(posedge clk) begin
    lbist_q <= (phase == PhaseLbist) && !rst && !start;
    if (rst || start) begin
      model_slice_q <= '0;
    end else begin
      model_slice_q <= model_slice;
      if (place) begin
        for (int j = 0; j < LNL_CLUSTER_BITS; j++) begin
          if (in_cluster[j]) begin
            model_slice_q[64*position+j] <= expected[j];
          end
        end
      end
    end
  end

  assign reseeded    = lbist_q && (phase == PhaseStream);
  assign model_slice = reseeded ? '0 : model_slice_q;

  // Model of the two slots, filled where the assembler fills them
  logic [1:0][LNL_CLUSTERS_PER_SLICE-1:0][LNL_CLUSTER_BITS-1:0] model_slot;

  always_ff @(posedge clk) begin
    if (place) begin
      for (int c = 0; c < LNL_CLUSTERS_PER_SLICE; c++) begin
        if (position == 3'(c)) begin
          model_slot[fill_slot][c] <= expected;
        end else if (position == '0) begin
          model_slot[fill_slot][c] <= '0;
        end
      end
    end
  end

  always_comb begin
    if (started && !rst) begin
      a_lbist_geometry :
      assert ((lbist_geometry.chain_count != '0)
          && (lbist_geometry.chain_count <= LNL_CHAIN_COUNT_W'(LNL_CHAINS))
          && (lbist_geometry.chain_length != '0));
      a_stream_count :
      assert ((stream_count != '0) && (stream_count <= LNL_CHAIN_COUNT_W'(LNL_CHAINS)));
      a_phase : assert (phase != 2'd3);
      a_position : assert (3'(fill_index) == position);
      a_stream_shape :
      assert (3'(u_dut.stream_last_index) + 3'd1 == 3'((stream_count + 9'd63) >> 6));
      a_stream_width :
      assert (u_dut.stream_last_mask == ~(64'('1) << 10'(stream_count - 9'(64 * ((stream_count - 9'd1) >> 6)))));
      a_position_range : assert ((phase == 2'd0) || (position < clusters));
      a_last_slice : assert (u_dut.last_slice == model_slice);
      a_merge : assert (!place || (u_dut.cluster == expected));
      a_slice_data : assert (!slice.valid || (slice.data == model_slot[take_slot]));

      // Held bits that are not zero in both phases, the reseed, and a taken
      // slice with held blocks all fall inside the cover depth
      c_lbist_held :
      cover (place && (phase == PhaseLbist) && ((held & ~generated) != '0) && mask[0]);
      c_stream_held :
      cover (place && (phase == PhaseStream) && (cmd_head.kind == LNL_CMD_GROUP) && (mask == '1)
          && (held != '0));
      c_literal_held :
      cover (place && (phase == PhaseStream) && (cmd_head.kind == LNL_CMD_LITERAL)
          && (mask == 8'h0F) && (held[7:0] != '0));
      c_short_held : cover (place && !in_cluster[63] && (mask == '1) && (held != '0));
      c_reseed : cover (reseeded && (model_slice_q != '0));
      c_taken_held : cover (take && reseeded);

      if (full[0] || (!fill_slot && (position != '0))) begin
        a_slot_0 : assert (u_dut.slot_data[0] == model_slot[0]);
      end
      if (full[1] || (fill_slot && (position != '0))) begin
        a_slot_1 : assert (u_dut.slot_data[1] == model_slot[1]);
      end
    end
  end

endmodule
