// Command former and decode queues at full size, as lnl_core connects them,
// with any stage, profile, pops, record and expect pushes. At the slice
// assembler's command port a pattern or literal command at the head carries
// a zero count, and the head holds until it is popped or the queues clear.
module lnl_command_head_rules
  import lnl_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst,
    input logic                                         clear,
    input lnl_stage_t                                   stage,
          lnl_profile_if.observer                       prof,
    input logic                                         rec_push,
    input lnl_record_t                                  rec_data,
    input logic                                         expect_push,
    input logic                   [LNL_EXPECT_BITS-1:0] expect_data,
    input logic                                         header_accept,
    input logic                                         cmd_pop,
    input logic                                         rec_pop,
    input logic                                         expect_pop
);

  lnl_cmd_if cmd ();
  lnl_record_if rec ();
  lnl_expect_if expect_q ();

  logic                            cmd_push;
  lnl_cmd_t                        cmd_data;
  logic                            literal_push;
  logic     [LNL_CLUSTER_BITS-1:0] literal_data;
  logic     [   LNL_CMD_CNT_W-1:0] cmd_count;
  logic     [   LNL_REC_CNT_W-1:0] rec_count;
  logic     [LNL_EXPECT_CNT_W-1:0] expect_count;

  assign cmd.pop      = cmd_pop;
  assign rec.pop      = rec_pop;
  assign expect_q.pop = expect_pop;

  lnl_command_former u_command_former (
      .clk         (clk),
      .rst         (rst),
      .stage       (stage),
      .prof        (prof),
      .cmd_push    (cmd_push),
      .cmd_data    (cmd_data),
      .literal_push(literal_push),
      .literal_data(literal_data)
  );

  lnl_decode_queues u_decode_queues (
      .clk            (clk),
      .rst            (rst),
      .clear          (clear),
      .cmd_push       (cmd_push),
      .cmd_data       (cmd_data),
      .literal_push   (literal_push),
      .literal_data   (literal_data),
      .cmd_count      (cmd_count),
      .rec_push       (rec_push),
      .rec_data       (rec_data),
      .rec_count      (rec_count),
      .expect_push    (expect_push),
      .expect_data    (expect_data),
      .expect_count   (expect_count),
      .header_accept  (header_accept),
      .active_geometry(prof.active.geometry),
      .cmd            (cmd.producer),
      .rec            (rec.producer),
      .expect_q       (expect_q.producer)
  );

  // Head of the last cycle, while it stayed
  logic                            head_stays;
  lnl_cmd_t                        last_cmd;
  logic     [LNL_CLUSTER_BITS-1:0] last_literal;

  always_ff @(posedge clk) begin
    head_stays   <= cmd.valid && !cmd.pop && !clear && !rst;
    last_cmd     <= cmd.cmd;
    last_literal <= cmd.literal;
  end

  // Command FIFO invariants. Entry k of the FIFO sits in the head flop (k = 0),
  // the next flop (k = 1), the late register or the macro's read data (k = 2),
  // and from k = 2 on also in the macro at fetch_ptr + k - 2. They make the
  // zero-count rule inductive at the full depth, where k-induction alone
  // would need as many steps as the FIFO has entries.
  localparam int unsigned CMD_W = $bits(lnl_cmd_t);
  localparam int unsigned DEPTH = LNL_CMD_DEPTH;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned SLOT_W = ADDR_W + 2;

  function automatic logic counted(lnl_cmd_t entry);
    return (entry.kind != LNL_CMD_GROUP) && (entry.count != '0);
  endfunction

  logic     [SLOT_W-1:0] fifo_count;
  logic     [ADDR_W-1:0] write_ptr;
  logic     [ADDR_W-1:0] fetch_ptr;
  logic                  late_valid;
  lnl_cmd_t              head_entry;
  lnl_cmd_t              next_entry;
  lnl_cmd_t              fetched_entry;

  assign fifo_count = SLOT_W'(u_decode_queues.u_cmd_fifo.count);
  assign write_ptr = u_decode_queues.u_cmd_fifo.write_ptr;
  assign fetch_ptr = u_decode_queues.u_cmd_fifo.fetch_ptr;
  assign late_valid = u_decode_queues.u_cmd_fifo.late_valid;
  assign head_entry = lnl_cmd_t'(u_decode_queues.u_cmd_fifo.head[CMD_W-1:0]);
  assign next_entry = lnl_cmd_t'(u_decode_queues.u_cmd_fifo.next_entry[CMD_W-1:0]);
  assign fetched_entry = late_valid ?
      lnl_cmd_t'(u_decode_queues.u_cmd_fifo.late_entry[CMD_W-1:0]) :
      lnl_cmd_t'(u_decode_queues.u_cmd_fifo.fetch_data[CMD_W-1:0]);

  // Start in reset
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (rst) begin
      reset_seen <= 1'b1;
    end
  end

  always_comb begin
    if (!reset_seen) begin
      a_reset_first : assume final (rst);
    end else begin
      a_zero_count :
      assert final (!cmd.valid || (cmd.cmd.kind == LNL_CMD_GROUP) || (cmd.cmd.count == '0));
      a_head_holds :
      assert final (!head_stays || (cmd.valid && (cmd.cmd == last_cmd) &&
          (cmd.literal == last_literal)));
      a_fifo_count : assert final (fifo_count <= SLOT_W'(DEPTH));
      a_fifo_pointers : assert final (write_ptr == ADDR_W'(fetch_ptr + fifo_count - 2'd2));
      a_fifo_late : assert final (!late_valid || (fifo_count >= SLOT_W'(3)));
      a_fifo_head : assert final ((fifo_count == '0) || !counted(head_entry));
      a_fifo_next : assert final ((fifo_count < SLOT_W'(2)) || !counted(next_entry));
      a_fifo_fetched : assert final ((fifo_count < SLOT_W'(3)) || !counted(fetched_entry));
    end
  end

  for (genvar a = 0; a < DEPTH; a++) begin : g_stored
    logic     [SLOT_W-1:0] slot;
    lnl_cmd_t              entry;

    assign slot = SLOT_W'(ADDR_W'(ADDR_W'(a) - fetch_ptr)) + SLOT_W'(2);
    assign entry = lnl_cmd_t'(
        u_decode_queues.u_cmd_fifo.u_storage.g_macro[0].u_macro.mem[a][CMD_W-1:0]);

    always_comb begin
      if (reset_seen) begin
        a_fifo_stored : assert final ((slot >= fifo_count) || !counted(entry));
      end
    end
  end

endmodule
