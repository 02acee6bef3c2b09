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

  localparam int unsigned COUNT_W = LNL_CMD_CNT_W;
  localparam int unsigned REC_COUNT_W = LNL_REC_CNT_W;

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

  // Occupancy models, one watched command and one watched record
  logic                            model_push;
  logic                            model_pop;
  logic     [         COUNT_W-1:0] model_count;
  logic                            tracking;
  logic     [         COUNT_W-1:0] ahead;
  lnl_cmd_t                        token;
  logic     [LNL_CLUSTER_BITS-1:0] token_literal;

  assign model_push = cmd_push;
  assign model_pop  = cmd_pop;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      model_count <= '0;
      tracking    <= 1'b0;
      ahead       <= '0;
    end else begin
      model_count <= model_count + COUNT_W'(model_push) - COUNT_W'(model_pop);
      if (tracking && model_pop) begin
        tracking <= (ahead != '0);
        ahead    <= ahead - 1'b1;
      end else if (!tracking && watch && model_push) begin
        tracking <= 1'b1;
        ahead    <= model_count - COUNT_W'(model_pop);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!tracking && watch && model_push) begin
      token         <= cmd_data;
      token_literal <= literal_data;
    end
  end

  // The watched record takes the geometry seen the cycle after its header
  logic          [REC_COUNT_W-1:0] rec_model;
  logic                            rec_tracking;
  logic                            rec_header_seen;
  logic                            rec_geometry_wait;
  logic          [REC_COUNT_W-1:0] rec_ahead;
  lnl_record_t                     rec_token;
  lnl_geometry_t                   rec_token_geometry;
  logic                            header_q;
  logic                            rec_start;

  assign rec_start = !rec_tracking && watch_record && rec_push;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      rec_model         <= '0;
      rec_tracking      <= 1'b0;
      rec_ahead         <= '0;
      header_q          <= 1'b0;
      rec_geometry_wait <= 1'b0;
      rec_header_seen   <= 1'b0;
    end else begin
      rec_model         <= rec_model + REC_COUNT_W'(rec_push) - REC_COUNT_W'(rec_pop);
      header_q          <= header_accept;
      rec_geometry_wait <= rec_start && header_accept;
      if (rec_tracking && rec_pop) begin
        rec_tracking <= (rec_ahead != '0);
        rec_ahead    <= rec_ahead - 1'b1;
      end else if (rec_start) begin
        rec_tracking <= 1'b1;
        rec_ahead    <= rec_model - REC_COUNT_W'(rec_pop);
      end
    end
  end

  // The geometry of a record pushed with its mask was written long before
  lnl_geometry_t owed_geometry;

  always_ff @(posedge clk) begin
    if (header_q) begin
      owed_geometry <= active_geometry;
    end
    if (rec_start) begin
      rec_token <= rec_data;
      rec_token_geometry <= header_q ? active_geometry : owed_geometry;
    end
    if (rec_geometry_wait) begin
      rec_token_geometry <= active_geometry;
    end
  end

  lnl_geometry_t head_record_geometry;

  assign head_record_geometry = rec_geometry_wait ? active_geometry : rec_token_geometry;

  // The controller pushes only with room, a header only with a free record
  // slot and no record owed, and the takers pop only a valid head
  always_comb begin
    if (!started) begin
      assume (rst);
    end
    assume (!cmd_push || (model_count < COUNT_W'(CMD_DEPTH)));
    assume (!cmd_push || (cmd_data.kind != lnl_cmd_kind_e'(2'd3)));
    assume (!cmd_pop || (model_count != '0));
    assume (!header_accept || (!record_owed && (rec_model < REC_COUNT_W'(LNL_REC_DEPTH))));
    assume (!(header_accept && mask_done));
    assume (!(header_q && mask_done));
    assume (!rec_pop || (rec_model != '0));
  end

  always_comb begin
    if (started && !rst) begin
      a_count : assert (cmd_count == model_count);
      a_valid : assert (cmd.valid == (model_count != '0));
      a_token_inside : assert (!tracking || (ahead < model_count));
      a_head_fields : assert (!tracking || (ahead != '0) || (cmd.cmd == token));
      a_head_literal :
      assert (!tracking || (ahead != '0) || (token.kind != LNL_CMD_LITERAL)
          || (cmd.literal == token_literal));
      a_rec_count : assert (rec_count == rec_model);
      a_rec_valid : assert (rec.valid == (rec_model != '0));
      a_rec_head_fields :
      assert (!rec_tracking || (rec_ahead != '0) || ((rec.record.seq == rec_token.seq)
          && (rec.record.pattern == rec_token.pattern)));
      a_rec_head_geometry :
      assert (!rec_tracking || (rec_ahead != '0) || (rec.record.geometry == head_record_geometry));
    end
  end

endmodule
