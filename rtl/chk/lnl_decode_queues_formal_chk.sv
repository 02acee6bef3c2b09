// Watched command and record through the decode queues and their lanes
module lnl_decode_queues_formal_chk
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
    input logic          [   LNL_CMD_CNT_W-1:0] cmd_count,
    input logic                                 cmd_pop,
    input logic                                 cmd_valid,
    input lnl_cmd_t                             cmd_head,
    input logic          [LNL_CLUSTER_BITS-1:0] cmd_literal,
    input logic                                 header_accept,
    input lnl_geometry_t                        active_geometry,
    input logic                                 rec_push,
    input lnl_record_t                          rec_data,
    input logic                                 rec_pop,
    input logic                                 rec_valid,
    input lnl_record_t                          rec_head
);

  localparam int unsigned COUNT_W = LNL_CMD_CNT_W;
  localparam int unsigned REC_COUNT_W = LNL_REC_CNT_W;

  // Watched pushes, picked by a small LFSR. A proof reads this file with
  // FORMAL defined and drives watch and watch_record itself, so that any push
  // can be watched.
  logic watch;
  logic watch_record;

`ifndef FORMAL
  logic [7:0] watch_lfsr;

  assign watch        = watch_lfsr[0];
  assign watch_record = watch_lfsr[3];

  always_ff @(posedge clk) begin
    if (rst) begin
      watch_lfsr <= 8'h01;
    end else begin
      watch_lfsr <= {
        watch_lfsr[6:0], watch_lfsr[7] ^ watch_lfsr[5] ^ watch_lfsr[4] ^ watch_lfsr[3]
      };
    end
  end
`endif

  // Command occupancy and one watched command
  logic                            model_push;
  logic                            model_pop;
  logic     [         COUNT_W-1:0] model_count;
  logic                            tracking;
  logic     [         COUNT_W-1:0] ahead;
  lnl_cmd_t                        token;
  logic     [LNL_CLUSTER_BITS-1:0] token_literal;

  assign model_push = cmd_push && (model_count != COUNT_W'(CMD_DEPTH));
  assign model_pop  = cmd_pop && (model_count != '0);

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

  // Record occupancy and one watched record, whose geometry is the one seen
  // the cycle after its header
  logic          [REC_COUNT_W-1:0] rec_model;
  logic                            rec_pushed;
  logic                            rec_popped;
  logic                            rec_start;
  logic                            rec_tracking;
  logic          [REC_COUNT_W-1:0] rec_ahead;
  logic                            rec_geometry_wait;
  logic                            owed_wait;
  lnl_record_t                     rec_token;
  lnl_geometry_t                   rec_token_geometry;
  lnl_geometry_t                   owed_geometry;
  lnl_geometry_t                   head_record_geometry;

  assign rec_pushed = rec_push && (rec_model != REC_COUNT_W'(LNL_REC_DEPTH));
  assign rec_popped = rec_pop && (rec_model != '0);
  assign rec_start  = !rec_tracking && watch_record && rec_pushed;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      rec_model         <= '0;
      rec_tracking      <= 1'b0;
      rec_ahead         <= '0;
      rec_geometry_wait <= 1'b0;
      owed_wait         <= 1'b0;
    end else begin
      rec_model         <= rec_model + REC_COUNT_W'(rec_pushed) - REC_COUNT_W'(rec_popped);
      rec_geometry_wait <= rec_start && header_accept;
      owed_wait         <= header_accept && !rec_push;
      if (rec_tracking && rec_popped) begin
        rec_tracking <= (rec_ahead != '0);
        rec_ahead    <= rec_ahead - 1'b1;
      end else if (rec_start) begin
        rec_tracking <= 1'b1;
        rec_ahead    <= rec_model - REC_COUNT_W'(rec_popped);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (owed_wait) begin
      owed_geometry <= active_geometry;
    end
    if (rec_start) begin
      rec_token          <= rec_data;
      rec_token_geometry <= owed_geometry;
    end
    if (rec_geometry_wait) begin
      rec_token_geometry <= active_geometry;
    end
  end

  assign head_record_geometry = rec_geometry_wait ? active_geometry : rec_token_geometry;

  // Each property is one expression, which lnl_decode_queues_formal also
  // asserts
  logic count_ok;
  logic valid_ok;
  logic token_inside_ok;
  logic head_fields_ok;
  logic head_literal_ok;
  logic rec_valid_ok;
  logic rec_head_fields_ok;
  logic rec_head_geometry_ok;

  assign count_ok = (cmd_count == model_count);
  assign valid_ok = (cmd_valid == (model_count != '0));
  assign token_inside_ok = !tracking || (ahead < model_count);
  assign head_fields_ok = !tracking || (ahead != '0) || (cmd_head == token);
  assign head_literal_ok = !tracking || (ahead != '0) || (token.kind != LNL_CMD_LITERAL)
      || (cmd_literal == token_literal);
  assign rec_valid_ok = (rec_valid == (rec_model != '0));
  assign rec_head_fields_ok = !rec_tracking || (rec_ahead != '0)
      || ((rec_head.seq == rec_token.seq) && (rec_head.pattern == rec_token.pattern));
  assign rec_head_geometry_ok = !rec_tracking || (rec_ahead != '0)
      || (rec_head.geometry == head_record_geometry);

  a_count :
  assert property (@(posedge clk) disable iff (rst) count_ok);
  a_valid :
  assert property (@(posedge clk) disable iff (rst) valid_ok);
  a_token_inside :
  assert property (@(posedge clk) disable iff (rst) token_inside_ok);
  a_head_fields :
  assert property (@(posedge clk) disable iff (rst) head_fields_ok);
  a_head_literal :
  assert property (@(posedge clk) disable iff (rst) head_literal_ok);
  a_rec_valid :
  assert property (@(posedge clk) disable iff (rst) rec_valid_ok);
  a_rec_head_fields :
  assert property (@(posedge clk) disable iff (rst) rec_head_fields_ok);
  a_rec_head_geometry :
  assert property (@(posedge clk) disable iff (rst) rec_head_geometry_ok);

endmodule

bind lnl_decode_queues lnl_decode_queues_formal_chk #(
    .CMD_DEPTH(CMD_DEPTH)
) u_formal_chk (
    .clk            (clk),
    .rst            (rst),
    .clear          (clear),
    .cmd_push       (cmd_push),
    .cmd_data       (cmd_data),
    .literal_data   (literal_data),
    .cmd_count      (cmd_count),
    .cmd_pop        (cmd.pop),
    .cmd_valid      (cmd.valid),
    .cmd_head       (cmd.cmd),
    .cmd_literal    (cmd.literal),
    .header_accept  (header_accept),
    .active_geometry(active_geometry),
    .rec_push       (rec_push),
    .rec_data       (rec_data),
    .rec_pop        (rec.pop),
    .rec_valid      (rec.valid),
    .rec_head       (rec.record)
);
