// Command FIFO with its literals, record queue and expect queue of the
// decode controller. Commands arrive from the controller's stage and carry
// their geometry. A record is pushed in the cycle of its header, when a swap
// has not yet reached the active bank, so we write the record's geometry one
// cycle later into a lane beside the record queue and forward it for the one
// cycle in which that slot may already be the head.
module lnl_decode_queues
  import lnl_pkg::*;
#(
    // Command FIFO depth, reduced only by the formal proof
    parameter int unsigned CMD_DEPTH = LNL_CMD_DEPTH
) (
    input logic clk,
    input logic rst,
    input logic clear,

    // Command push side
    input  logic                            cmd_push,
    input  lnl_cmd_t                        cmd_data,
    input  logic                            literal_push,
    input  logic     [LNL_CLUSTER_BITS-1:0] literal_data,
    output logic     [   LNL_CMD_CNT_W-1:0] cmd_count,

    // Record push side, geometry comes from the lane
    input  logic                            rec_push,
    input  lnl_record_t                     rec_data,
    output logic        [LNL_REC_CNT_W-1:0] rec_count,

    // Expect push side
    input  logic                        expect_push,
    input  logic [ LNL_EXPECT_BITS-1:0] expect_data,
    output logic [LNL_EXPECT_CNT_W-1:0] expect_count,

    // Record geometry, written the cycle after the header
    input logic          header_accept,
    input lnl_geometry_t active_geometry,

    lnl_cmd_if.producer    cmd,
    lnl_record_if.producer rec,
    lnl_expect_if.producer expect_q
);

  localparam int unsigned REC_ADDR_W = $clog2(LNL_REC_DEPTH);
  localparam int unsigned CMD_W = $bits(lnl_cmd_t);
  localparam int unsigned ENTRY_W = CMD_W + LNL_CLUSTER_BITS;
  localparam int unsigned REC_W = $bits(lnl_record_t);
  localparam int unsigned GEOMETRY_W = $bits(lnl_geometry_t);
  localparam logic [REC_ADDR_W-1:0] REC_LAST = REC_ADDR_W'(LNL_REC_DEPTH - 1);
  localparam int unsigned CMD_MACROS = 2;
  localparam int unsigned MACRO_W = 64;

  // The command FIFO is laid out and timed as two register-file macros side by side
  if (ENTRY_W > CMD_MACROS * MACRO_W) begin : g_bad_entry
    $error("lnl_decode_queues: a command entry must fit two 64-bit register-file macros");
  end

  logic [REC_W-1:0] rec_head;
  logic rec_empty;
  // Room is checked on the registered counts, so the full flags go unused, and
  // only the command FIFO's next entry is read
  /* verilator lint_off UNUSEDSIGNAL */
  logic rec_full;
  logic cmd_full;
  logic [REC_W-1:0] rec_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [REC_ADDR_W-1:0] rec_write_ptr;
  logic [REC_ADDR_W-1:0] rec_read_ptr;

  // Command FIFO, each entry a command with its literal beside it. Only a
  // literal command stores its cluster, so other entries read zero there.
  logic [LNL_CLUSTER_BITS-1:0] literal_entry;
  logic [ENTRY_W-1:0] cmd_entry;
  logic [ENTRY_W-1:0] cmd_head;
  // The next entry's literal is not forecast
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ENTRY_W-1:0] cmd_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cmd_empty;

  assign literal_entry = literal_push ? literal_data : '0;
  assign cmd_entry = {literal_entry, cmd_data};

  lnl_rf_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear),
      .push     (cmd_push),
      .push_data(cmd_entry),
      .pop      (cmd.pop),
      .head     (cmd_head),
      .next     (cmd_next),
      .empty    (cmd_empty),
      .full     (cmd_full),
      .count    (cmd_count)
  );

  assign cmd.valid   = !cmd_empty;
  assign cmd.cmd     = lnl_cmd_t'(cmd_head[CMD_W-1:0]);
  assign cmd.literal = cmd_head[ENTRY_W-1:CMD_W];

  // Record geometry, written the cycle after the header
  logic                  pending;
  logic [REC_ADDR_W-1:0] pending_rec_slot;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      pending <= 1'b0;
    end else begin
      pending <= header_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (header_accept) begin
      pending_rec_slot <= rec_write_ptr;
    end
  end

  // Record queue
  lnl_fifo #(
      .WIDTH(REC_W),
      .DEPTH(LNL_REC_DEPTH)
  ) u_rec_fifo (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear),
      .push     (rec_push),
      .push_data(rec_data),
      .pop      (rec.pop),
      .head     (rec_head),
      .next     (rec_next),
      .empty    (rec_empty),
      .full     (rec_full),
      .count    (rec_count),
      .write_ptr(rec_write_ptr)
  );

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      rec_read_ptr <= '0;
    end else if (rec.pop && !rec_empty) begin
      rec_read_ptr <= (rec_read_ptr == REC_LAST) ? '0 : rec_read_ptr + 1'b1;
    end
  end

  // Record geometry lane
  lnl_geometry_t rec_lane_head;
  lnl_geometry_t rec_geometry;
  logic          rec_forward;

  lnl_storage #(
      .WIDTH(GEOMETRY_W),
      .DEPTH(LNL_REC_DEPTH)
  ) u_rec_geometry (
      .clk       (clk),
      .write     (pending),
      .write_addr(pending_rec_slot),
      .write_data(active_geometry),
      .read_addr (rec_read_ptr),
      .read_data (rec_lane_head)
  );

  assign rec_forward  = pending && (rec_read_ptr == pending_rec_slot);
  assign rec_geometry = rec_forward ? active_geometry : rec_lane_head;

  // Chains at or above the chain count are always masked
  logic [LNL_CHAINS-1:0] unused_chains;

  always_comb begin
    for (int i = 0; i < LNL_CHAINS; i++) begin
      unused_chains[i] = (LNL_CHAIN_COUNT_W'(i) >= rec_geometry.chain_count);
    end
  end

  lnl_record_t rec_head_fields;

  assign rec_head_fields = lnl_record_t'(rec_head);

  always_comb begin
    rec.record = rec_head_fields;
    rec.record.geometry = rec_geometry;
    rec.record.mask = rec_head_fields.mask | unused_chains;
  end

  assign rec.valid = !rec_empty;

  // Expect queue
  logic expect_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic expect_full;
  logic [$clog2(LNL_EXPECT_DEPTH)-1:0] expect_write_ptr;
  logic [LNL_EXPECT_BITS-1:0] expect_next;
  /* verilator lint_on UNUSEDSIGNAL */

  lnl_fifo #(
      .WIDTH(LNL_EXPECT_BITS),
      .DEPTH(LNL_EXPECT_DEPTH)
  ) u_expect_fifo (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear),
      .push     (expect_push),
      .push_data(expect_data),
      .pop      (expect_q.pop),
      .head     (expect_q.word),
      .next     (expect_next),
      .empty    (expect_empty),
      .full     (expect_full),
      .count    (expect_count),
      .write_ptr(expect_write_ptr)
  );

  assign expect_q.valid = !expect_empty;

  // Launch forecast, straight from the command FIFO's flops
  assign cmd.count = cmd_count;
  assign cmd.next_cmd = lnl_cmd_t'(cmd_next[CMD_W-1:0]);

endmodule
