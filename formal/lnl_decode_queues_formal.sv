// Watched command with its literal and watched record with its geometry
// through lnl_decode_queues
module lnl_decode_queues_formal
  import lnl_pkg::*;
#(
    parameter int unsigned CMD_DEPTH = LNL_CMD_DEPTH
) (
    input logic                                 clk,
    input logic                                 rst,
    input logic                                 clear,
    input logic                                 cmd_push,
    input lnl_cmd_t                             cmd_data,
    input logic          [LNL_CLUSTER_BITS-1:0] literal_data,
    input logic                                 header_accept,
    input logic                                 header_new_mask,
    input logic                                 mask_done,
    input lnl_record_t                          rec_data,
    input lnl_geometry_t                        active_geometry,
    input logic                                 cmd_pop,
    input logic                                 rec_pop,
    input logic                                 watch,
    input logic                                 watch_record
);

  lnl_cmd_if cmd ();
  lnl_record_if rec ();
  lnl_expect_if expect_q ();

  logic                        literal_push;
  logic                        rec_push;
  logic [   LNL_CMD_CNT_W-1:0] cmd_count;
  logic [   LNL_REC_CNT_W-1:0] rec_count;
  logic [LNL_EXPECT_CNT_W-1:0] expect_count;

  assign literal_push = cmd_push && (cmd_data.kind == LNL_CMD_LITERAL);
  assign cmd.pop      = cmd_pop;
  assign rec.pop      = rec_pop;
  assign expect_q.pop = 1'b0;

  lnl_decode_queues #(
      .CMD_DEPTH(CMD_DEPTH)
  ) u_dut (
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
      .expect_push    (1'b0),
      .expect_data    ('0),
      .expect_count   (expect_count),
      .header_accept  (header_accept),
      .active_geometry(active_geometry),
      .cmd            (cmd.producer),
      .rec            (rec.producer),
      .expect_q       (expect_q.producer)
  );

  // Reset first
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // A header pushes its record at once, or with the last word of its new mask
  logic record_owed;

  assign rec_push = (header_accept && !header_new_mask) || (record_owed && mask_done);

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      record_owed <= 1'b0;
    end else if (header_accept && header_new_mask) begin
      record_owed <= 1'b1;
    end else if (mask_done) begin
      record_owed <= 1'b0;
    end
  end

  // Any command and any record can be the watched one, and the queue
  // occupancy is the bound checker's
  assign u_dut.u_formal_chk.watch        = watch;
  assign u_dut.u_formal_chk.watch_record = watch_record;

  logic [LNL_CMD_CNT_W-1:0] model_count;
  logic [LNL_REC_CNT_W-1:0] rec_model;
  logic                     header_q;

  assign model_count = u_dut.u_formal_chk.model_count;
  assign rec_model   = u_dut.u_formal_chk.rec_model;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      header_q <= 1'b0;
    end else begin
      header_q <= header_accept;
    end
  end

  // The controller pushes only with room, a header only with a free record
  // slot and no record owed, and the takers pop only a valid head
  always_comb begin
    if (!started) begin
      assume (rst);
    end
    assume (!cmd_push || (model_count < LNL_CMD_CNT_W'(CMD_DEPTH)));
    assume (!cmd_push || (cmd_data.kind != lnl_cmd_kind_e'(2'd3)));
    assume (!cmd_pop || (model_count != '0));
    assume (!header_accept || (!record_owed && (rec_model < LNL_REC_CNT_W'(LNL_REC_DEPTH))));
    assume (!(header_accept && mask_done));
    assume (!(header_q && mask_done));
    assume (!rec_pop || (rec_model != '0));
  end

  // The bound checker's properties as immediate assertions, because Yosys
  // checks a clocked assertion one cycle late. The proof deletes the
  // checker's own copies. The checker has no record count, so that check
  // stays here.
  always_comb begin
    if (started && !rst) begin
      a_count : assert (u_dut.u_formal_chk.count_ok);
      a_valid : assert (u_dut.u_formal_chk.valid_ok);
      a_token_inside : assert (u_dut.u_formal_chk.token_inside_ok);
      a_head_fields : assert (u_dut.u_formal_chk.head_fields_ok);
      a_head_literal : assert (u_dut.u_formal_chk.head_literal_ok);
      a_rec_count : assert (rec_count == rec_model);
      a_rec_valid : assert (u_dut.u_formal_chk.rec_valid_ok);
      a_rec_head_fields : assert (u_dut.u_formal_chk.rec_head_fields_ok);
      a_rec_head_geometry : assert (u_dut.u_formal_chk.rec_head_geometry_ok);
    end
  end

endmodule
