// Slice assembler. It places one 64-bit cluster per cycle into a two-slot
// ping-pong, from the PRPG with the LBIST cell during the LBIST phase and from
// the command FIFO afterwards. Each placement passes a block merge that takes
// held 8-chain blocks from the last-slice register, which keeps the last bit
// placed for every chain. The LFSR steps once per cluster placed, the last
// LBIST cluster reseeds it, and the fill forecast for the sequencer comes from
// flops only.
module lnl_slice_assembler
  import lnl_pkg::*;
(
    input logic                 clk,
    input logic                 rst,
          lnl_session_if.unit   session,
    // The configuration bus is shared, and we read only the seeds and LBIST settings
    /* verilator lint_off UNUSEDSIGNAL */
    input lnl_cfg_t             cfg,
    /* verilator lint_on UNUSEDSIGNAL */
          lnl_cmd_if.consumer   cmd,
          lnl_slice_if.producer slice
);

  localparam int unsigned SLOTS = 2;

  typedef enum logic [1:0] {
    PHASE_IDLE   = 2'd0,
    PHASE_LBIST  = 2'd1,
    PHASE_STREAM = 2'd2
  } phase_e;

  typedef logic [LNL_CLUSTERS_PER_SLICE-1:0][LNL_CLUSTER_BITS-1:0] slot_t;

  phase_e                         phase;
  logic   [            SLOTS-1:0] full;
  logic                           fill_slot;
  logic   [LNL_CLUSTER_IDX_W-1:0] fill_index;
  logic                           take_slot;
  slot_t                          slot_data         [SLOTS];

  logic   [                 15:0] patterns_left;
  logic   [  LNL_CHAIN_LEN_W-1:0] lbist_slice;
  logic   [      LNL_GROUP_W-1:0] group_done;
  logic   [LNL_CLUSTER_IDX_W-1:0] stream_last_index;
  logic   [ LNL_CLUSTER_BITS-1:0] stream_last_mask;

  // Slice shape from a chain count: index of the last cluster and its bit mask
  function automatic logic [LNL_CLUSTER_IDX_W-1:0] last_index_of(
      logic [LNL_CHAIN_COUNT_W-1:0] chain_count);
    logic [LNL_CHAIN_COUNT_W-7:0] whole;
    whole = chain_count[LNL_CHAIN_COUNT_W-1:6];
    if (chain_count[5:0] == '0) begin
      whole = whole - 1'b1;
    end
    return LNL_CLUSTER_IDX_W'(whole);
  endfunction

  function automatic logic [LNL_CLUSTER_BITS-1:0] last_mask_of(logic [5:0] width);
    logic [LNL_CLUSTER_BITS-1:0] mask;
    for (int b = 0; b < LNL_CLUSTER_BITS; b++) begin
      mask[b] = (width == '0) || (6'(b) < width);
    end
    return mask;
  endfunction

  // Geometry in force
  logic [LNL_CLUSTER_IDX_W-1:0] last_index;
  logic [ LNL_CLUSTER_BITS-1:0] last_mask;
  logic [  LNL_CHAIN_LEN_W-1:0] lbist_last_slice;

  assign lbist_last_slice = session.lbist_geometry.chain_length - 1'b1;

  always_comb begin
    if (phase == PHASE_LBIST) begin
      last_index = last_index_of(session.lbist_geometry.chain_count);
      last_mask  = last_mask_of(session.lbist_geometry.chain_count[5:0]);
    end else begin
      last_index = stream_last_index;
      last_mask  = stream_last_mask;
    end
  end

  // Work decision
  logic fill_free;
  logic lbist_work;
  logic stream_work;
  logic is_group;
  logic is_literal;
  logic is_pattern;
  logic group_last;
  logic place;
  logic slot_last;
  logic lbist_final;
  logic take_fire;

  assign fill_free = !full[fill_slot] && !session.start && !session.stop && !rst;
  assign lbist_work = (phase == PHASE_LBIST) && fill_free;
  assign stream_work = (phase == PHASE_STREAM) && fill_free && cmd.valid;
  assign is_group = (cmd.cmd.kind == LNL_CMD_GROUP);
  assign is_literal = (cmd.cmd.kind == LNL_CMD_LITERAL);
  assign is_pattern = (cmd.cmd.kind == LNL_CMD_PATTERN);
  assign group_last = ({1'b0, group_done} + 1'b1) >= {1'b0, cmd.cmd.count};

  assign place = lbist_work || (stream_work && (is_group || is_literal));
  assign slot_last = (fill_index == last_index);
  assign lbist_final = lbist_work && slot_last && (lbist_slice == lbist_last_slice)
      && (patterns_left == 16'd1);
  assign cmd.pop = stream_work && (!is_group || group_last);
  assign take_fire = slice.take && full[take_slot];

  // Pseudorandom generator
  logic                             prpg_load;
  logic      [      LNL_LFSR_W-1:0] prpg_seed;
  lnl_cell_t                        prpg_cell;
  logic      [LNL_CLUSTER_BITS-1:0] prpg_cluster;
  logic      [      LNL_LFSR_W-1:0] prpg_state;

  assign prpg_load = session.start || lbist_final;
  assign prpg_seed = (session.start && (session.lbist_patterns != '0)) ? cfg.lbist_seed
      : cfg.stream_seed;
  assign prpg_cell = (phase == PHASE_LBIST) ? cfg.lbist_cell : cmd.cmd.cell_sel;

  lnl_prpg u_prpg (
      .clk     (clk),
      .rst     (rst),
      .load    (prpg_load),
      .seed    (prpg_seed),
      .step    (place),
      .cell_sel(prpg_cell),
      .cluster (prpg_cluster),
      .state   (prpg_state)
  );

  // Held blocks. The LBIST mask reads the state that generates the cluster,
  // before this cycle's step.
  slot_t                              last_slice;
  logic  [      LNL_CLUSTER_BITS-1:0] held;
  logic  [LNL_BLOCKS_PER_CLUSTER-1:0] lbist_mask;
  logic  [LNL_BLOCKS_PER_CLUSTER-1:0] merge_mask;

  assign held = last_slice[fill_index];
  assign lbist_mask = ~lnl_lbist_refresh(prpg_state, cfg.lbist_hold);

  always_comb begin
    if (phase == PHASE_LBIST) begin
      merge_mask = lbist_mask;
    end else if (is_literal) begin
      merge_mask = cmd.cmd.block_mask;
    end else begin
      merge_mask = {LNL_BLOCKS_PER_CLUSTER{cmd.cmd.hold}};
    end
  end

  // Cluster to place
  logic [LNL_CLUSTER_BITS-1:0] generated;
  logic [LNL_CLUSTER_BITS-1:0] cluster;
  logic [LNL_CLUSTER_BITS-1:0] write_mask;

  always_comb begin
    generated = prpg_cluster;
    if ((phase == PHASE_STREAM) && is_literal) begin
      generated = cmd.literal;
    end
    for (int b = 0; b < LNL_BLOCKS_PER_CLUSTER; b++) begin
      cluster[b*LNL_BLOCK_BITS+:LNL_BLOCK_BITS] = merge_mask[b]
          ? held[b*LNL_BLOCK_BITS+:LNL_BLOCK_BITS] : generated[b*LNL_BLOCK_BITS+:LNL_BLOCK_BITS];
    end
    write_mask = '1;
    if (slot_last) begin
      cluster    = cluster & last_mask;
      write_mask = last_mask;
    end
  end

  // Last-slice register. Chains at or above the chain count keep their bits.
  // The reseed clear wins over the last LBIST cluster's write, so every
  // stream starts from zeros.
  always_ff @(posedge clk) begin
    if (rst || session.start || lbist_final) begin
      last_slice <= '0;
    end else if (place) begin
      for (int c = 0; c < LNL_CLUSTERS_PER_SLICE; c++) begin
        if (fill_index == LNL_CLUSTER_IDX_W'(c)) begin
          last_slice[c] <= cluster | (last_slice[c] & ~write_mask);
        end
      end
    end
  end

  // Phase, ping-pong and counters
  always_ff @(posedge clk) begin
    if (rst) begin
      phase             <= PHASE_IDLE;
      full              <= '0;
      fill_slot         <= 1'b0;
      fill_index        <= '0;
      take_slot         <= 1'b0;
      patterns_left     <= '0;
      lbist_slice       <= '0;
      group_done        <= '0;
      stream_last_index <= LNL_CLUSTER_IDX_W'(LNL_CLUSTERS_PER_SLICE - 1);
      stream_last_mask  <= '1;
    end else if (session.start) begin
      phase         <= (session.lbist_patterns == '0) ? PHASE_STREAM : PHASE_LBIST;
      full          <= '0;
      fill_slot     <= 1'b0;
      fill_index    <= '0;
      take_slot     <= 1'b0;
      patterns_left <= session.lbist_patterns;
      lbist_slice   <= '0;
      group_done    <= '0;
    end else begin
      if (session.stop) begin
        phase <= PHASE_IDLE;
      end else if (lbist_final) begin
        phase <= PHASE_STREAM;
      end

      if (place) begin
        fill_index <= slot_last ? '0 : fill_index + 1'b1;
        if (slot_last) begin
          fill_slot <= !fill_slot;
        end
      end

      for (int s = 0; s < SLOTS; s++) begin
        if (place && slot_last && (fill_slot == 1'(s))) begin
          full[s] <= 1'b1;
        end else if (take_fire && (take_slot == 1'(s))) begin
          full[s] <= 1'b0;
        end
      end
      if (take_fire) begin
        take_slot <= !take_slot;
      end

      if (lbist_work && slot_last) begin
        if (lbist_slice == lbist_last_slice) begin
          lbist_slice   <= '0;
          patterns_left <= patterns_left - 1'b1;
        end else begin
          lbist_slice <= lbist_slice + 1'b1;
        end
      end

      if (stream_work && is_group) begin
        group_done <= group_last ? '0 : group_done + 1'b1;
      end

      if (stream_work && is_pattern) begin
        stream_last_index <= last_index_of(cmd.cmd.geometry.chain_count);
        stream_last_mask  <= last_mask_of(cmd.cmd.geometry.chain_count[5:0]);
      end
    end
  end

  // Slot data. The first cluster of a slice zeroes the others, so clusters
  // past the slice's count read as zero.
  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int c = 0; c < LNL_CLUSTERS_PER_SLICE; c++) begin
        if (place && (fill_slot == 1'(s))) begin
          if (fill_index == LNL_CLUSTER_IDX_W'(c)) begin
            slot_data[s][c] <= cluster;
          end else if (fill_index == '0) begin
            slot_data[s][c] <= '0;
          end
        end
      end
    end
  end

  // Take side
  assign slice.valid = full[take_slot];
  assign slice.data  = slot_data[take_slot];

  // Launch forecast. Only flops feed fill_cycles, so no push, pop or take of
  // this cycle reaches it. The FIFO's next entry is a data-only flop holding
  // anything while fewer than two entries are present, so count gates it.
  localparam int unsigned SUM_W = LNL_FILL_CYCLES_W + 1;
  localparam logic [SUM_W-1:0] SUM_LATE = SUM_W'(LNL_FILL_LATE);

  // Clusters a command still gives, saturated
  function automatic logic [SUM_W-1:0] clusters_left(
      lnl_cmd_kind_e kind, logic [LNL_GROUP_W-1:0] count, logic [LNL_GROUP_W-1:0] done);
    logic [LNL_GROUP_W-1:0] left;
    left = count - done;
    case (kind)
      LNL_CMD_GROUP:   return (left >= LNL_GROUP_W'(LNL_FILL_LATE)) ? SUM_LATE : SUM_W'(left);
      LNL_CMD_LITERAL: return SUM_W'(1);
      default:         return '0;
    endcase
  endfunction

  function automatic logic [LNL_FILL_CYCLES_W-1:0] saturate_fill(logic [SUM_W-1:0] cycles);
    return (cycles >= SUM_LATE) ? LNL_FILL_LATE : LNL_FILL_CYCLES_W'(cycles);
  endfunction

  logic             head_is_pattern;
  logic [SUM_W-1:0] slice_clusters;
  logic [SUM_W-1:0] lacking;
  logic [SUM_W-1:0] head_supply;
  logic [SUM_W-1:0] next_supply;
  logic [SUM_W-1:0] later_supply;
  logic [SUM_W-1:0] supply;
  logic [SUM_W-1:0] stream_fill;

  assign head_is_pattern = (phase == PHASE_STREAM) && cmd.valid && is_pattern;

  // Clusters the take slot lacks
  always_comb begin
    slice_clusters = SUM_W'(last_index) + 1'b1;
    if (head_is_pattern) begin
      slice_clusters = SUM_W'(last_index_of(cmd.cmd.geometry.chain_count)) + 1'b1;
    end
  end

  assign lacking = SUM_W'(slice_clusters - SUM_W'(fill_index));

  // Clusters in the FIFO: head, next, and at least one per later entry
  always_comb begin
    head_supply  = cmd.valid ? clusters_left(cmd.cmd.kind, cmd.cmd.count, group_done) : '0;
    next_supply  = '0;
    later_supply = '0;
    if (cmd.count >= LNL_CMD_CNT_W'(2)) begin
      next_supply = clusters_left(cmd.next_cmd.kind, cmd.next_cmd.count, '0);
    end
    if (cmd.count >= LNL_CMD_CNT_W'(LNL_FILL_LATE + 2)) begin
      later_supply = SUM_LATE;
    end else if (cmd.count > LNL_CMD_CNT_W'(2)) begin
      later_supply = SUM_W'(cmd.count - LNL_CMD_CNT_W'(2));
    end
  end

  assign supply = head_supply + next_supply + later_supply;
  assign stream_fill = (supply >= lacking) ? lacking + SUM_W'(head_is_pattern) : SUM_LATE;

  always_comb begin
    if (full[take_slot]) begin
      slice.fill_cycles = '0;
    end else begin
      unique case (phase)
        PHASE_LBIST:  slice.fill_cycles = saturate_fill(lacking);
        PHASE_STREAM: slice.fill_cycles = saturate_fill(stream_fill);
        default:      slice.fill_cycles = LNL_FILL_LATE;
      endcase
    end
  end

endmodule
