// Command token through lnl_decode_queues with its literal and geometry lanes
module lnl_decode_queues_formal
  import lnl_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst,
    input logic                                 clear,
    input logic                                 cmd_push,
    input lnl_cmd_t                             cmd_data,
    input logic          [LNL_CLUSTER_BITS-1:0] literal_data,
    input lnl_geometry_t                        active_geometry,
    input logic                                 cmd_pop,
    input logic                                 watch
);

  localparam int unsigned CountW = LNL_CMD_CNT_W;

  lnl_cmd_if cmd ();
  lnl_record_if rec ();
  lnl_expect_if expect_q ();

  logic                        header_accept;
  logic                        literal_push;
  logic [   LNL_CMD_CNT_W-1:0] cmd_count;
  logic [   LNL_REC_CNT_W-1:0] rec_count;
  logic [LNL_EXPECT_CNT_W-1:0] expect_count;

  assign header_accept = cmd_push && (cmd_data.kind == LNL_CMD_PATTERN);
  assign literal_push  = cmd_push && (cmd_data.kind == LNL_CMD_LITERAL);
  assign cmd.pop       = cmd_pop;
  assign rec.pop       = 1'b0;
  assign expect_q.pop  = 1'b0;

  lnl_decode_queues u_dut (
      .clk            (clk),
      .rst            (rst),
      .clear          (clear),
      .cmd_push       (cmd_push),
      .cmd_data       (cmd_data),
      .literal_push   (literal_push),
      .literal_data   (literal_data),
      .cmd_count      (cmd_count),
      .rec_push       (1'b0),
      .rec_data       ('0),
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

  // Occupancy model and one watched command
  logic                                 model_push;
  logic                                 model_pop;
  logic          [          CountW-1:0] model_count;
  logic                                 header_last;
  logic                                 tracking;
  logic          [          CountW-1:0] ahead;
  lnl_cmd_t                             token;
  logic          [LNL_CLUSTER_BITS-1:0] token_literal;
  logic                                 geometry_wait;
  lnl_geometry_t                        token_geometry;
  lnl_geometry_t                        head_geometry;

  assign model_push = cmd_push;
  assign model_pop  = cmd_pop;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      model_count   <= '0;
      header_last   <= 1'b0;
      tracking      <= 1'b0;
      ahead         <= '0;
      geometry_wait <= 1'b0;
    end else begin
      model_count   <= model_count + CountW'(model_push) - CountW'(model_pop);
      header_last   <= header_accept;
      geometry_wait <= 1'b0;
      if (tracking && model_pop) begin
        tracking <= (ahead != '0);
        ahead    <= ahead - 1'b1;
      end else if (!tracking && watch && model_push) begin
        tracking      <= 1'b1;
        ahead         <= model_count - CountW'(model_pop);
        geometry_wait <= header_accept;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!tracking && watch && model_push) begin
      token         <= cmd_data;
      token_literal <= literal_data;
    end
    if (geometry_wait) begin
      token_geometry <= active_geometry;
    end
  end

  // The controller pushes only with room, never a literal right after a
  // header, and the assembler pops only a valid head
  always_comb begin
    if (!started) begin
      assume (rst);
    end
    assume (!cmd_push || (model_count < CountW'(LNL_CMD_DEPTH)));
    assume (!cmd_push || (cmd_data.kind != lnl_cmd_kind_e'(2'd3)));
    assume (!(header_last && literal_push));
    assume (!cmd_pop || (model_count != '0));
  end

  always_comb begin
    if (token.kind != LNL_CMD_PATTERN) begin
      head_geometry = token.geometry;
    end else if (geometry_wait) begin
      head_geometry = active_geometry;
    end else begin
      head_geometry = token_geometry;
    end
  end

  always_comb begin
    if (started && !rst) begin
      a_count : assert (cmd_count == model_count);
      a_valid : assert (cmd.valid == (model_count != '0));
      a_token_inside : assert (!tracking || (ahead < model_count));
      a_head_fields :
      assert (!tracking || (ahead != '0) || ((cmd.cmd.kind == token.kind)
          && (cmd.cmd.count == token.count) && (cmd.cmd.cell_sel == token.cell_sel)));
      a_head_literal :
      assert (!tracking || (ahead != '0) || (token.kind != LNL_CMD_LITERAL)
          || (cmd.literal == token_literal));
      a_head_geometry : assert (!tracking || (ahead != '0) || (cmd.cmd.geometry == head_geometry));
    end
  end

endmodule
