// Slice assembler with a command port that behaves as m16.sby proves of the
// command former and decode queues: the head holds until it is popped or the
// queues clear, which lnl_core does with the session start, and a pattern or
// literal command at the head carries a zero count. The kind of a held head
// is kept here and the count of such a command is cleared, so a sequence
// those units can send passes unchanged.
module lnl_slice_assembler_legal
  import lnl_pkg::*;
(
    input logic                 clk,
    input logic                 rst,
          lnl_session_if.unit   session,
    input lnl_cfg_t             cfg,
          lnl_cmd_if.consumer   cmd_in,
          lnl_slice_if.producer slice
);

  lnl_cmd_if cmd ();

  logic          holding;
  lnl_cmd_kind_e held_kind;

  // Head held since the last cycle
  always_ff @(posedge clk) begin
    if (rst || session.start) begin
      holding <= 1'b0;
    end else begin
      holding <= cmd.valid && !cmd.pop;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      held_kind <= LNL_CMD_GROUP;
    end else begin
      held_kind <= cmd.cmd.kind;
    end
  end

  assign cmd.valid = cmd_in.valid || holding;

  always_comb begin
    cmd.cmd = cmd_in.cmd;
    if (holding) begin
      cmd.cmd.kind = held_kind;
    end
    if (cmd.valid && (cmd.cmd.kind != LNL_CMD_GROUP)) begin
      cmd.cmd.count = '0;
    end
  end

  assign cmd.literal  = cmd_in.literal;
  assign cmd.count    = cmd_in.count;
  assign cmd.next_cmd = cmd_in.next_cmd;

  // Pop out. It leaves through a register because eqy cuts its cones at the
  // ports, and the held kind above must see the pop from the state.
  logic pop_seen;

  always_ff @(posedge clk) begin
    if (rst) begin
      pop_seen <= 1'b0;
    end else begin
      pop_seen <= cmd.pop;
    end
  end

  assign cmd_in.pop = pop_seen;

  lnl_slice_assembler u_slice_assembler (
      .clk    (clk),
      .rst    (rst),
      .session(session),
      .cfg    (cfg),
      .cmd    (cmd),
      .slice  (slice)
  );

endmodule
