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

  logic [        7:0] watch_lfsr;
  logic               watch;
  logic               model_push;
  logic               model_pop;
  logic [COUNT_W-1:0] model_count;
  logic               tracking;
  logic [COUNT_W-1:0] ahead;
  logic [  WIDTH-1:0] token;

  assign watch      = watch_lfsr[0];
  assign model_push = push && (model_count != COUNT_W'(DEPTH));
  assign model_pop  = pop && (model_count != '0);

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

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst); a_count :
  assert property (count == model_count);
  a_empty :
  assert property (empty == (model_count == '0));
  a_full :
  assert property (full == (model_count == COUNT_W'(DEPTH)));
  a_token_inside :
  assert property (tracking |-> ahead < model_count);
  a_token_at_head :
  assert property ((tracking && ahead == '0) |-> head == token);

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
