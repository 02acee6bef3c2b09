// Token proof of lnl_fifo at a small depth and width
module lnl_fifo_formal #(
    parameter  int unsigned WIDTH   = 4,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst,
    input logic             clear,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    input logic             watch
);

  logic [  WIDTH-1:0] head;
  logic               empty;
  logic               full;
  logic [COUNT_W-1:0] count;
  logic [ ADDR_W-1:0] write_ptr;

  lnl_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .head     (head),
      .empty    (empty),
      .full     (full),
      .count    (count),
      .write_ptr(write_ptr)
  );

  // Reset first
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end
  end

  // Occupancy model and one watched entry
  logic               model_push;
  logic               model_pop;
  logic [COUNT_W-1:0] model_count;
  logic               tracking;
  logic [COUNT_W-1:0] ahead;
  logic [  WIDTH-1:0] token;

  assign model_push = push && (model_count != COUNT_W'(DEPTH));
  assign model_pop  = pop && (model_count != '0);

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

  always_comb begin
    if (started && !rst) begin
      a_count : assert (count == model_count);
      a_empty : assert (empty == (model_count == '0));
      a_full : assert (full == (model_count == COUNT_W'(DEPTH)));
      a_token_inside : assert (!tracking || (ahead < model_count));
      a_token_at_head : assert (!tracking || (ahead != '0) || (head == token));
    end
  end

endmodule
