// Command token through the decode queues and their lanes
module lnl_decode_queues_formal_chk
  import lnl_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst,
    input logic                                 clear,
    input logic                                 cmd_push,
    input lnl_cmd_t                             cmd_data,
    input logic          [LNL_CLUSTER_BITS-1:0] literal_data,
    input logic                                 header_accept,
    input lnl_geometry_t                        active_geometry,
    input logic          [   LNL_CMD_CNT_W-1:0] cmd_count,
    input logic                                 cmd_pop,
    input logic                                 cmd_valid,
    input lnl_cmd_t                             cmd_head,
    input logic          [LNL_CLUSTER_BITS-1:0] cmd_literal
);

  localparam int unsigned CountW = LNL_CMD_CNT_W;

  logic          [                 7:0] watch_lfsr;
  logic                                 watch;
  logic                                 model_push;
  logic                                 model_pop;
  logic          [          CountW-1:0] model_count;
  logic                                 tracking;
  logic          [          CountW-1:0] ahead;
  lnl_cmd_t                             token;
  logic          [LNL_CLUSTER_BITS-1:0] token_literal;
  logic                                 geometry_wait;
  lnl_geometry_t                        token_geometry;
  lnl_geometry_t                        head_geometry;

  assign watch      = watch_lfsr[0];
  assign model_push = cmd_push && (model_count != CountW'(LNL_CMD_DEPTH));
  assign model_pop  = cmd_pop && (model_count != '0);

  // Watched push, picked by a small LFSR
  always_ff @(posedge clk) begin
    if (rst) begin
      watch_lfsr <= 8'h01;
    end else begin
      watch_lfsr <= {
        watch_lfsr[6:0], watch_lfsr[7] ^ watch_lfsr[5] ^ watch_lfsr[4] ^ watch_lfsr[3]
      };
    end
  end

  // Occupancy model and one watched command
  always_ff @(posedge clk) begin
    if (rst || clear) begin
      model_count   <= '0;
      tracking      <= 1'b0;
      ahead         <= '0;
      geometry_wait <= 1'b0;
    end else begin
      model_count   <= model_count + CountW'(model_push) - CountW'(model_pop);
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

  always_comb begin
    if (token.kind != LNL_CMD_PATTERN) begin
      head_geometry = token.geometry;
    end else if (geometry_wait) begin
      head_geometry = active_geometry;
    end else begin
      head_geometry = token_geometry;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst); a_count :
  assert property (cmd_count == model_count);
  a_valid :
  assert property (cmd_valid == (model_count != '0));
  a_token_inside :
  assert property (tracking |-> ahead < model_count);
  a_head_fields :
  assert property ((tracking && ahead == '0) |-> ((cmd_head.kind == token.kind)
      && (cmd_head.count == token.count) && (cmd_head.cell_sel == token.cell_sel)));
  a_head_literal :
  assert property ((tracking && ahead == '0 && token.kind == LNL_CMD_LITERAL)
      |-> cmd_literal == token_literal);
  a_head_geometry :
  assert property ((tracking && ahead == '0) |-> cmd_head.geometry == head_geometry);

endmodule

bind lnl_decode_queues lnl_decode_queues_formal_chk u_formal_chk (
    .clk            (clk),
    .rst            (rst),
    .clear          (clear),
    .cmd_push       (cmd_push),
    .cmd_data       (cmd_data),
    .literal_data   (literal_data),
    .header_accept  (header_accept),
    .active_geometry(active_geometry),
    .cmd_count      (cmd_count),
    .cmd_pop        (cmd.pop),
    .cmd_valid      (cmd.valid),
    .cmd_head       (cmd.cmd),
    .cmd_literal    (cmd.literal)
);
