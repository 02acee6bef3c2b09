// Assertions of the slice assembler
module lnl_slice_assembler_chk
  import lnl_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst,
    input logic                                  start,
    input logic                                  stop,
    input logic                                  place,
    input logic                                  lbist_work,
    input logic                                  slot_last,
    input logic                                  short_last,
    input logic                                  lbist_final,
    input logic                                  prpg_load,
    input logic          [       LNL_LFSR_W-1:0] prpg_state,
    input logic          [                  1:0] full,
    input logic                                  fill_slot,
    input logic                                  take_slot,
    input logic                                  slice_valid,
    input logic                                  slice_take,
    input logic                                  cmd_valid,
    input logic                                  cmd_pop,
    input logic                                  stream_work,
    input lnl_cmd_kind_e                         cmd_kind,
    input logic          [      LNL_GROUP_W-1:0] cmd_count,
    input logic          [LNL_CHAIN_COUNT_W-1:0] cmd_chain_count,
    input logic          [LNL_FILL_CYCLES_W-1:0] fill_cycles,
    input logic                                  head_is_pattern,
    input logic          [    LNL_CMD_CNT_W-1:0] fifo_count,
    input logic                                  next_used,
    input logic                                  supply_short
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
    .supply_short   ((phase == 2'd2) && !full[take_slot] && (supply < lacking))
);
