// Cluster accounting of the slice assembler in the stream phase
module lnl_slice_assembler_formal_chk
  import lnl_pkg::*;
(
    input logic                            clk,
    input logic                            rst,
    input logic                            start,
    input logic                            stop,
    input logic                            stream,
    input logic                            place,
    input logic                            fill_free,
    input logic                            cmd_valid,
    input logic                            cmd_pop,
    input lnl_cmd_kind_e                   cmd_kind,
    input logic          [LNL_GROUP_W-1:0] cmd_count
);

  localparam int unsigned PlacedW = LNL_GROUP_W + 1;

  logic               is_group;
  logic               is_literal;
  logic               is_pattern;
  logic [PlacedW-1:0] placed_q;
  logic [PlacedW-1:0] placed_now;

  assign is_group   = stream && cmd_valid && (cmd_kind == LNL_CMD_GROUP);
  assign is_literal = stream && cmd_valid && (cmd_kind == LNL_CMD_LITERAL);
  assign is_pattern = stream && cmd_valid && (cmd_kind == LNL_CMD_PATTERN);
  assign placed_now = placed_q + PlacedW'(place && stream);

  // Clusters placed for the command at the head
  always_ff @(posedge clk) begin
    if (rst || start) begin
      placed_q <= '0;
    end else begin
      placed_q <= cmd_pop ? '0 : placed_now;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst || start);

  // Exactly once per asked cluster
  a_place_has_cmd :
  assert property ((place && stream) |-> (is_group || is_literal));
  a_group_within :
  assert property (is_group |-> placed_now <= PlacedW'(cmd_count));
  a_group_exact :
  assert property ((cmd_pop && is_group) |-> placed_now == PlacedW'(cmd_count));
  a_literal_once :
  assert property (is_literal |-> (cmd_pop == place));
  a_literal_first :
  assert property (is_literal |-> placed_q == '0);
  a_pattern_none :
  assert property (is_pattern |-> !place);

  // Progress: a head command is worked on in the cycle a slot is free
  a_head_served :
  assert property ((stream && cmd_valid && fill_free) |-> (place || cmd_pop));

endmodule

bind lnl_slice_assembler lnl_slice_assembler_formal_chk u_formal_chk (
    .clk      (clk),
    .rst      (rst),
    .start    (session.start),
    .stop     (session.stop),
    .stream   (phase == 2'd2),
    .place    (place),
    .fill_free(fill_free),
    .cmd_valid(cmd.valid),
    .cmd_pop  (cmd.pop),
    .cmd_kind (cmd.cmd.kind),
    .cmd_count(cmd.cmd.count)
);
