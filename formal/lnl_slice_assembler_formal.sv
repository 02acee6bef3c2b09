// Cluster accounting and fill forecast of lnl_slice_assembler with abstract
// commands
module lnl_slice_assembler_formal
  import lnl_pkg::*;
(
    input logic                            clk,
    input logic                            rst,
    input logic                            start,
    input logic                            stop,
    input logic                            cmd_valid,
    input lnl_cmd_t                        cmd_head,
    input logic     [   LNL_CMD_CNT_W-1:0] cmd_count,
    input lnl_cmd_t                        cmd_next,
    input logic     [LNL_CLUSTER_BITS-1:0] literal,
    input logic                            take
);

  localparam int unsigned PlacedW = LNL_GROUP_W + 1;

  lnl_session_if session ();
  lnl_cmd_if cmd ();
  lnl_slice_if slice ();
  lnl_cfg_t cfg;

  assign session.start          = start;
  assign session.stop           = stop;
  assign session.phase          = '0;
  assign session.armed          = 1'b0;
  assign session.running        = 1'b0;
  assign session.lbist_active   = 1'b0;
  assign session.lbist_patterns = '0;
  assign session.lbist_geometry = '0;
  assign cmd.valid              = cmd_valid;
  assign cmd.cmd                = cmd_head;
  assign cmd.literal            = literal;
  assign cmd.count              = cmd_count;
  assign cmd.next_cmd           = cmd_next;
  assign slice.take             = take;
  assign cfg                    = '0;

  lnl_slice_assembler u_dut (
      .clk    (clk),
      .rst    (rst),
      .session(session.unit),
      .cfg    (cfg),
      .cmd    (cmd.consumer),
      .slice  (slice.producer)
  );

  logic place;
  logic pop;

  assign place = u_dut.place;
  assign pop   = cmd.pop;

  // Reset first
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Slice shape of a chain count
  function automatic logic [2:0] clusters_of(logic [LNL_CHAIN_COUNT_W-1:0] chain_count);
    return 3'((chain_count + 9'd63) >> 6);
  endfunction

  // Command head, slot and phase models
  logic                            head_held_q;
  lnl_cmd_t                        head_q;
  logic     [LNL_CLUSTER_BITS-1:0] literal_q;
  logic                            stream_q;
  logic     [         PlacedW-1:0] placed_q;
  logic     [                 2:0] slice_clusters_q;
  logic     [                 2:0] fill_q;
  logic     [                 1:0] full_q;
  logic                            slot_done;
  logic                            slot_taken;

  assign slot_done  = place && (fill_q + 3'd1 == slice_clusters_q);
  assign slot_taken = take && (full_q != '0);

  always_ff @(posedge clk) begin
    if (rst) begin
      slice_clusters_q <= 3'(LNL_CLUSTERS_PER_SLICE);
    end else if (pop && (cmd_head.kind == LNL_CMD_PATTERN)) begin
      slice_clusters_q <= clusters_of(cmd_head.geometry.chain_count);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      head_held_q <= 1'b0;
      stream_q    <= 1'b0;
      placed_q    <= '0;
      fill_q      <= '0;
      full_q      <= '0;
    end else if (start) begin
      head_held_q <= 1'b0;
      stream_q    <= 1'b1;
      placed_q    <= '0;
      fill_q      <= '0;
      full_q      <= '0;
    end else begin
      head_held_q <= cmd_valid && !pop;
      stream_q    <= stream_q && !stop;
      placed_q    <= pop ? '0 : placed_q + PlacedW'(place);
      if (place) begin
        fill_q <= slot_done ? '0 : fill_q + 3'd1;
      end
      full_q <= full_q + 2'(slot_done) - 2'(slot_taken);
    end
  end

  always_ff @(posedge clk) begin
    head_q    <= cmd_head;
    literal_q <= literal;
  end

  // The command FIFO holds its head until a pop and clears at start. Groups
  // are never empty, and patterns come at slice boundaries with a legal
  // chain count. The sequencer takes only an offered slice.
  always_comb begin
    if (!started) begin
      assume (rst);
    end
    if (head_held_q && !start) begin
      assume (cmd_valid && (cmd_head == head_q) && (literal == literal_q));
    end
    if (cmd_valid) begin
      assume (cmd_head.kind != lnl_cmd_kind_e'(2'd3));
      assume ((cmd_head.kind != LNL_CMD_GROUP) || (cmd_head.count != '0));
      assume ((cmd_head.kind != LNL_CMD_PATTERN) || ((fill_q == '0)
          && (cmd_head.geometry.chain_count != '0)
          && (cmd_head.geometry.chain_count <= LNL_CHAIN_COUNT_W'(LNL_CHAINS))));
    end
    assume (!take || slice.valid);
  end

  // Command FIFO seen through its count, head and next entry. The next entry
  // moves to the head on a pop and holds otherwise, also in the start cycle,
  // because the clear takes effect at its end. Later entries are unseen.
  // A pattern command follows the head only where the head completes the
  // slice being filled.
  logic                         linked_q = 1'b0;
  logic     [LNL_CMD_CNT_W-1:0] count_q;
  lnl_cmd_t                     next_q;
  logic                         pop_q;
  logic     [LNL_CMD_CNT_W-1:0] count_after_pop;
  logic     [      PlacedW-1:0] head_left;
  logic     [              2:0] fill_lacking;

  always_ff @(posedge clk) begin
    linked_q <= started && !rst && !start;
    count_q  <= cmd_count;
    next_q   <= cmd_next;
    pop_q    <= pop;
  end

  assign count_after_pop = count_q - LNL_CMD_CNT_W'(pop_q);
  assign head_left = (cmd_head.kind == LNL_CMD_GROUP) ? PlacedW'(cmd_head.count) - placed_q
      : PlacedW'(cmd_head.kind == LNL_CMD_LITERAL);
  assign fill_lacking = slice_clusters_q - fill_q;

  always_comb begin
    assume (cmd_valid == (cmd_count != '0));
    assume (cmd_count <= LNL_CMD_CNT_W'(LNL_CMD_DEPTH));
    if (linked_q) begin
      assume ((cmd_count == count_after_pop) || (cmd_count == count_after_pop + 1'b1));
      if (pop_q && (count_q >= LNL_CMD_CNT_W'(2))) begin
        assume (cmd_head == next_q);
      end
      if (!pop_q && (count_q != '0)) begin
        assume (cmd_head == head_q);
      end
      if (!pop_q && (count_q >= LNL_CMD_CNT_W'(2))) begin
        assume (cmd_next == next_q);
      end
    end
    if (cmd_count >= LNL_CMD_CNT_W'(2)) begin
      assume (cmd_next.kind != lnl_cmd_kind_e'(2'd3));
      assume ((cmd_next.kind != LNL_CMD_GROUP) || (cmd_next.count != '0));
      assume ((cmd_next.kind != LNL_CMD_PATTERN) || ((cmd_head.kind != LNL_CMD_PATTERN)
          && (head_left >= PlacedW'(fill_lacking))));
    end
  end

  // Fill forecast: zero exactly when the take slot is full, one less each
  // quiet cycle, and a full take slot when it runs out
  logic [LNL_FILL_CYCLES_W-1:0] fill;
  logic [LNL_FILL_CYCLES_W-1:0] fill_prev_q;
  logic                         quiet;
  logic                         quiet_q;
  logic                         due_armed_q;
  logic [LNL_FILL_CYCLES_W-1:0] due_q;
  logic [LNL_FILL_CYCLES_W-1:0] due_now;

  assign fill = slice.fill_cycles;
  assign quiet = !start && !stop;
  assign due_now = (due_armed_q && (due_q < fill)) ? due_q : fill;

  always_ff @(posedge clk) begin
    fill_prev_q <= fill;
    quiet_q     <= quiet;
    if (rst || !quiet || slice.valid) begin
      due_armed_q <= 1'b0;
      due_q       <= '0;
    end else if (fill < LNL_FILL_LATE) begin
      due_armed_q <= 1'b1;
      due_q       <= due_now - 1'b1;
    end else if (due_armed_q) begin
      due_q <= due_q - 1'b1;
    end
  end

  always_comb begin
    if (started && !rst) begin
      a_fill_zero_full : assert ((fill == '0) == slice.valid);
      a_fill_bound : assert (fill <= LNL_FILL_LATE);
      a_fill_due : assert (!due_armed_q || (due_q != '0) || slice.valid);
      a_fill_within_due : assert (!due_armed_q || slice.valid || (fill <= due_q));
      a_due_bound : assert (!due_armed_q || (due_q < LNL_FILL_LATE - 1'b1));
    end
    if (linked_q && !rst && quiet_q && (fill_prev_q != '0) && (fill_prev_q < LNL_FILL_LATE)) begin
      a_fill_counts_down : assert (fill == fill_prev_q - 1'b1);
    end
  end

  logic is_group;
  logic is_literal;
  logic is_pattern;
  logic [PlacedW-1:0] placed_now;

  assign is_group   = cmd_valid && (cmd_head.kind == LNL_CMD_GROUP);
  assign is_literal = cmd_valid && (cmd_head.kind == LNL_CMD_LITERAL);
  assign is_pattern = cmd_valid && (cmd_head.kind == LNL_CMD_PATTERN);
  assign placed_now = placed_q + PlacedW'(place);

  always_comb begin
    if (started && !rst && !start) begin
      // Exactly once per asked cluster
      a_place_has_cmd : assert (!place || is_group || is_literal);
      a_pop_has_cmd : assert (!pop || cmd_valid);
      a_group_within : assert (!is_group || (placed_now <= PlacedW'(cmd_head.count)));
      a_group_exact : assert (!(pop && is_group) || (placed_now == PlacedW'(cmd_head.count)));
      a_literal_once : assert (!is_literal || (pop == place));
      a_literal_first : assert (!is_literal || (placed_q == '0));
      a_pattern_none : assert (!is_pattern || !place);
    end
    if (started && !rst) begin

      // Assembler state agrees with the models
      a_group_progress : assert (placed_q == PlacedW'(u_dut.group_done));
      a_fill_position : assert (fill_q == 3'(u_dut.fill_index));
      a_slice_shape : assert (slice_clusters_q == 3'(u_dut.stream_last_index) + 3'd1);
      a_full_slots : assert (full_q == 2'(u_dut.full[0]) + 2'(u_dut.full[1]));
      a_ping_pong : assert (u_dut.fill_slot == (u_dut.take_slot ^ full_q[0]));
      a_take_side : assert ((full_q == '0) || u_dut.full[u_dut.take_slot]);
      a_fill_range : assert ((fill_q < slice_clusters_q) && (full_q != 2'd3));
      a_phase : assert (u_dut.phase == (stream_q ? 2'd2 : 2'd0));
      a_partial_held :
      assert ((placed_q == '0) || (head_held_q && (head_q.kind == LNL_CMD_GROUP)
          && (placed_q < PlacedW'(head_q.count))));

      // Slots fill after the slice's cluster count, in ping-pong order
      a_slot_room : assert (!place || (full_q != 2'd2));
      a_offer : assert (slice.valid == (full_q != '0));

      // Progress: a head command is worked on in the cycle a slot is free
      a_head_served :
      assert (!(stream_q && cmd_valid && (full_q != 2'd2) && !start && !stop) || place || pop);
      a_idle_quiet : assert (stream_q || !(place || pop));
    end
  end

endmodule
