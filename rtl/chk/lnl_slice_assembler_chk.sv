// Assertions of the slice assembler
module lnl_slice_assembler_chk
  import lnl_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst,
    input logic                                       start,
    input logic                                       stop,
    input logic                                       place,
    input logic                                       lbist_work,
    input logic                                       slot_last,
    input logic                                       short_last,
    input logic                                       lbist_final,
    input logic                                       prpg_load,
    input logic          [            LNL_LFSR_W-1:0] prpg_state,
    input logic          [                       1:0] full,
    input logic                                       fill_slot,
    input logic                                       take_slot,
    input logic                                       slice_valid,
    input logic                                       slice_take,
    input logic                                       cmd_valid,
    input logic                                       cmd_pop,
    input logic                                       stream_work,
    input lnl_cmd_kind_e                              cmd_kind,
    input logic          [           LNL_GROUP_W-1:0] cmd_count,
    input logic          [     LNL_CHAIN_COUNT_W-1:0] cmd_chain_count,
    input logic          [     LNL_FILL_CYCLES_W-1:0] fill_cycles,
    input logic                                       head_is_pattern,
    input logic          [         LNL_CMD_CNT_W-1:0] fifo_count,
    input logic                                       next_used,
    input logic                                       supply_short,
    input logic          [      LNL_LBIST_HOLD_W-1:0] lbist_hold,
    input logic                                       cmd_hold,
    input logic          [LNL_BLOCKS_PER_CLUSTER-1:0] cmd_block_mask,
    input logic          [LNL_BLOCKS_PER_CLUSTER-1:0] merge_mask,
    input logic          [     LNL_CLUSTER_IDX_W-1:0] fill_index,
    input logic          [     LNL_CLUSTER_IDX_W-1:0] last_index,
    input logic          [      LNL_CLUSTER_BITS-1:0] last_mask,
    input logic          [      LNL_CLUSTER_BITS-1:0] generated,
    input logic          [      LNL_CLUSTER_BITS-1:0] cluster,
    input logic          [            LNL_CHAINS-1:0] last_slice
);

  logic quiet;

  assign quiet = !start && !stop;

  // Ping-pong
  a_place_free :
  assert property (@(posedge clk) disable iff (rst) place |-> !full[fill_slot]);

  a_take_full :
  assert property (@(posedge clk) disable iff (rst) slice_take |-> slice_valid);

  a_full_on_last :
  assert property (@(posedge clk) disable iff (rst) (place && slot_last && !start) |=> full[$past(
      fill_slot
  )]);

  a_full_held :
  assert property (@(posedge clk) disable iff (rst)
      (!start && full[take_slot] && !slice_take) |=> full[$past(
      take_slot
  )]);

  // LFSR steps once per placed cluster, and the last LBIST cluster reseeds it
  a_lfsr_step :
  assert property (@(posedge clk) disable iff (rst)
      (place && !prpg_load) |=> (prpg_state == lnl_lfsr_step(
      $past(prpg_state), LNL_LFSR_POLY
  )));

  a_lfsr_hold :
  assert property (@(posedge clk) disable iff (rst) (!place && !prpg_load) |=> (prpg_state == $past(
      prpg_state
  )));

  a_reseed_last :
  assert property (@(posedge clk) disable iff (rst) lbist_final |-> (place && slot_last));

  // Command FIFO read side
  a_pop_valid :
  assert property (@(posedge clk) disable iff (rst) cmd_pop |-> cmd_valid);

  a_cmd_kind :
  assert property (@(posedge clk) disable iff (rst)
      cmd_valid |-> (cmd_kind inside {LNL_CMD_GROUP, LNL_CMD_LITERAL, LNL_CMD_PATTERN}));

  a_group_count :
  assert property (@(posedge clk) disable iff (rst)
      (cmd_valid && (cmd_kind == LNL_CMD_GROUP)) |-> (cmd_count != '0));

  a_pattern_geometry :
  assert property (@(posedge clk) disable iff (rst)
      (cmd_valid && (cmd_kind == LNL_CMD_PATTERN))
      |-> ((cmd_chain_count != '0)
      && (cmd_chain_count <= LNL_CHAIN_COUNT_W'(LNL_CHAINS))));

  // Launch forecast: a count of cycles to a full take slot, kept as promised
  a_fill_zero_full :
  assert property (@(posedge clk) disable iff (rst) (fill_cycles == '0) == slice_valid);

  a_fill_range :
  assert property (@(posedge clk) disable iff (rst) fill_cycles <= LNL_FILL_LATE);

  a_fill_counts_down :
  assert property (@(posedge clk) disable iff (rst)
      (quiet && (fill_cycles != '0) && (fill_cycles < LNL_FILL_LATE))
      |=> (fill_cycles == $past(
      fill_cycles
  ) - 1'b1));

  a_fill_one :
  assert property (@(posedge clk) disable iff (rst) (quiet && (fill_cycles == 3'd1)) |=> slice_valid);

  a_fill_two :
  assert property (@(posedge clk) disable iff (rst)
      (quiet && (fill_cycles == 3'd2)) ##1 quiet |=> slice_valid);

  a_fill_three :
  assert property (@(posedge clk) disable iff (rst)
      (quiet && (fill_cycles == 3'd3)) ##1 quiet [* 2] |=> slice_valid);

  // Command shape: a group holds all of its blocks or none
  a_group_mask :
  assert property (@(posedge clk) disable iff (rst)
      (cmd_valid && (cmd_kind == LNL_CMD_GROUP))
      |-> (cmd_block_mask == {LNL_BLOCKS_PER_CLUSTER{cmd_hold}}));

  // Merge mask from the command, or from LFSR cells 40 + b, 48 + b and 56 + b
  // of the generating state in the LBIST phase
  logic [LNL_BLOCKS_PER_CLUSTER-1:0] expected_mask;
  logic [      LNL_CLUSTER_BITS-1:0] hold_bits;
  logic [      LNL_CLUSTER_BITS-1:0] in_cluster;
  logic [      LNL_CLUSTER_BITS-1:0] held;
  logic [            LNL_CHAINS-1:0] in_range;

  always_comb begin
    for (int b = 0; b < LNL_BLOCKS_PER_CLUSTER; b++) begin
      expected_mask[b] = cmd_block_mask[b];
      if (lbist_work) begin
        expected_mask[b] = !(((lbist_hold < 2'd1) || prpg_state[40+b])
            && ((lbist_hold < 2'd2) || prpg_state[48+b])
            && ((lbist_hold < 2'd3) || prpg_state[56+b]));
      end
      hold_bits[b*LNL_BLOCK_BITS+:LNL_BLOCK_BITS] = {LNL_BLOCK_BITS{expected_mask[b]}};
    end
    in_cluster = slot_last ? last_mask : '1;
    held = last_slice[fill_index*LNL_CLUSTER_BITS+:LNL_CLUSTER_BITS];
    for (int c = 0; c < LNL_CLUSTERS_PER_SLICE; c++) begin
      if (LNL_CLUSTER_IDX_W'(c) < last_index) begin
        in_range[c*LNL_CLUSTER_BITS+:LNL_CLUSTER_BITS] = '1;
      end else if (LNL_CLUSTER_IDX_W'(c) == last_index) begin
        in_range[c*LNL_CLUSTER_BITS+:LNL_CLUSTER_BITS] = last_mask;
      end else begin
        in_range[c*LNL_CLUSTER_BITS+:LNL_CLUSTER_BITS] = '0;
      end
    end
  end

  a_merge_mask :
  assert property (@(posedge clk) disable iff (rst) place |-> (merge_mask == expected_mask));

  a_lbist_no_hold :
  assert property (@(posedge clk) disable iff (rst)
      (lbist_work && (lbist_hold == '0)) |-> (merge_mask == '0));

  // Placed cluster: held blocks from the last-slice register, the rest
  // generated, zero past the width
  a_held_blocks :
  assert property (@(posedge clk) disable iff (rst)
      place |-> (((cluster ^ held) & hold_bits & in_cluster) == '0));

  a_generated_blocks :
  assert property (@(posedge clk) disable iff (rst)
      place |-> (((cluster ^ generated) & ~hold_bits & in_cluster) == '0));

  a_past_width :
  assert property (@(posedge clk) disable iff (rst) place |-> ((cluster & ~in_cluster) == '0));

  // Last-slice register: cleared by a start and by the reseed, written by a
  // placement in range, unchanged otherwise
  logic [LNL_CHAINS-1:0] written_bits;
  logic [LNL_CHAINS-1:0] written_value;
  logic [LNL_CHAINS-1:0] next_slice_q;
  logic [LNL_CHAINS-1:0] out_of_range_q;
  logic [LNL_CHAINS-1:0] kept_q;

  always_comb begin
    written_bits  = '0;
    written_value = '0;
    if (place) begin
      written_bits[fill_index*LNL_CLUSTER_BITS+:LNL_CLUSTER_BITS]  = in_cluster;
      written_value[fill_index*LNL_CLUSTER_BITS+:LNL_CLUSTER_BITS] = cluster & in_cluster;
    end
  end

  always_ff @(posedge clk) begin
    next_slice_q   <= (last_slice & ~written_bits) | written_value;
    out_of_range_q <= ~in_range;
    kept_q         <= last_slice & ~in_range;
  end

  a_last_slice_start :
  assert property (@(posedge clk) disable iff (rst) start |=> (last_slice == '0));

  a_last_slice_reseed :
  assert property (@(posedge clk) disable iff (rst) lbist_final |=> (last_slice == '0));

  a_last_slice_reset :
  assert property (@(posedge clk) rst |=> (last_slice == '0));

  a_last_slice_write :
  assert property (@(posedge clk) disable iff (rst)
      (!start && !lbist_final) |=> (last_slice == next_slice_q));

  a_last_slice_range :
  assert property (@(posedge clk) disable iff (rst)
      (!start && !lbist_final) |=> ((last_slice & out_of_range_q) == kept_q));

  // Coverage
  c_fill_pattern_head :
  cover property (@(posedge clk) disable iff (rst)
      head_is_pattern && (fill_cycles != '0) && (fill_cycles < LNL_FILL_LATE));

  c_fill_next_entry :
  cover property (@(posedge clk) disable iff (rst)
      next_used && (fill_cycles > 3'd1) && (fill_cycles < LNL_FILL_LATE));

  c_fill_later_entry :
  cover property (@(posedge clk) disable iff (rst)
      (fifo_count > LNL_CMD_CNT_W'(2)) && (fill_cycles == 3'd3));

  c_fill_short :
  cover property (@(posedge clk) disable iff (rst) supply_short && (fifo_count != '0));

  c_both_full :
  cover property (@(posedge clk) disable iff (rst) full == '1);

  c_take_while_placing :
  cover property (@(posedge clk) disable iff (rst) place && slice_take);

  c_lbist_reseed :
  cover property (@(posedge clk) disable iff (rst) lbist_final);

  c_short_last_lbist :
  cover property (@(posedge clk) disable iff (rst) place && lbist_work && slot_last && short_last);

  c_short_last_group :
  cover property (@(posedge clk) disable iff (rst)
      place && !lbist_work && cmd_kind == LNL_CMD_GROUP && slot_last && short_last);

  c_short_last_literal :
  cover property (@(posedge clk) disable iff (rst)
      place && !lbist_work && cmd_kind == LNL_CMD_LITERAL && slot_last && short_last);

  c_hold_group :
  cover property (@(posedge clk) disable iff (rst)
      place && !lbist_work && (cmd_kind == LNL_CMD_GROUP) && (cmd_block_mask == '1));

  c_hold_group_short_last :
  cover property (@(posedge clk) disable iff (rst)
      place && !lbist_work && (cmd_kind == LNL_CMD_GROUP) && (cmd_block_mask == '1)
      && slot_last && short_last);

  c_literal_hold_blocks :
  cover property (@(posedge clk) disable iff (rst)
      place && !lbist_work && (cmd_kind == LNL_CMD_LITERAL) && (cmd_block_mask != '0)
      && (cmd_block_mask != '1));

  c_lbist_hold_1 :
  cover property (@(posedge clk) disable iff (rst)
      lbist_work && (lbist_hold == 2'd1) && (merge_mask != '0));

  c_lbist_hold_2 :
  cover property (@(posedge clk) disable iff (rst)
      lbist_work && (lbist_hold == 2'd2) && (merge_mask != '0));

  c_lbist_hold_3 :
  cover property (@(posedge clk) disable iff (rst)
      lbist_work && (lbist_hold == 2'd3) && (merge_mask != '0));

  c_lbist_hold_reseed :
  cover property (@(posedge clk) disable iff (rst) lbist_final && (merge_mask != '0));

  c_pattern_command :
  cover property (@(posedge clk) disable iff (rst)
      stream_work && cmd_pop && cmd_kind == LNL_CMD_PATTERN);

endmodule

bind lnl_slice_assembler lnl_slice_assembler_chk u_chk (
    .clk            (clk),
    .rst            (rst),
    .start          (session.start),
    .stop           (session.stop),
    .place          (place),
    .lbist_work     (lbist_work),
    .slot_last      (slot_last),
    .short_last     (!last_mask[lnl_pkg::LNL_CLUSTER_BITS-1]),
    .lbist_final    (lbist_final),
    .prpg_load      (prpg_load),
    .prpg_state     (prpg_state),
    .full           (full),
    .fill_slot      (fill_slot),
    .take_slot      (take_slot),
    .slice_valid    (slice.valid),
    .slice_take     (slice.take),
    .cmd_valid      (cmd.valid),
    .cmd_pop        (cmd.pop),
    .stream_work    (stream_work),
    .cmd_kind       (cmd.cmd.kind),
    .cmd_count      (cmd.cmd.count),
    .cmd_chain_count(cmd.cmd.geometry.chain_count),
    .fill_cycles    (slice.fill_cycles),
    .head_is_pattern(head_is_pattern),
    .fifo_count     (cmd.count),
    .next_used      ((cmd.count >= lnl_pkg::LNL_CMD_CNT_W'(2)) && (next_supply != '0)),
    .supply_short   ((phase == 2'd2) && !full[take_slot] && (supply < lacking)),
    .lbist_hold     (cfg.lbist_hold),
    .cmd_hold       (cmd.cmd.hold),
    .cmd_block_mask (cmd.cmd.block_mask),
    .merge_mask     (merge_mask),
    .fill_index     (fill_index),
    .last_index     (last_index),
    .last_mask      (last_mask),
    .generated      (generated),
    .cluster        (cluster),
    .last_slice     (last_slice)
);
