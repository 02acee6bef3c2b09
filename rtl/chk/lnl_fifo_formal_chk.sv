// Token check of lnl_fifo
module lnl_fifo_formal_chk #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst,
    input logic               clear,
    input logic               push,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop,
    input logic [  WIDTH-1:0] head,
    input logic               empty,
    input logic               full,
    input logic [COUNT_W-1:0] count
);

  logic               model_push;
  logic               model_pop;
  logic [COUNT_W-1:0] model_count;
  logic               tracking;
  logic [COUNT_W-1:0] ahead;
  logic [  WIDTH-1:0] token;

  assign model_push = push && (model_count != COUNT_W'(DEPTH));
  assign model_pop  = pop && (model_count != '0);

  // Watched push, picked by a small LFSR. A proof reads this file with
  // FORMAL defined and drives watch itself, so that any push can be watched.
  logic watch;

`ifndef FORMAL
  logic [7:0] watch_lfsr;

  assign watch = watch_lfsr[0];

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

  // Occupancy model and one watched entry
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
      token <= push_data;
    end
  end

  // Each property is one expression, which lnl_fifo_formal also asserts
  logic count_ok;
  logic empty_ok;
  logic full_ok;
  logic token_inside_ok;
  logic token_at_head_ok;

  assign count_ok = (count == model_count);
  assign empty_ok = (empty == (model_count == '0));
  assign full_ok = (full == (model_count == COUNT_W'(DEPTH)));
  assign token_inside_ok = !tracking || (ahead < model_count);
  assign token_at_head_ok = !tracking || (ahead != '0) || (head == token);

  a_count :
  assert property (@(posedge clk) disable iff (rst) count_ok);
  a_empty :
  assert property (@(posedge clk) disable iff (rst) empty_ok);
  a_full :
  assert property (@(posedge clk) disable iff (rst) full_ok);
  a_token_inside :
  assert property (@(posedge clk) disable iff (rst) token_inside_ok);
  a_token_at_head :
  assert property (@(posedge clk) disable iff (rst) token_at_head_ok);

endmodule

bind lnl_fifo lnl_fifo_formal_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_formal_chk (
    .clk      (clk),
    .rst      (rst),
    .clear    (clear),
    .push     (push),
    .push_data(push_data),
    .pop      (pop),
    .head     (head),
    .empty    (empty),
    .full     (full),
    .count    (count)
);
