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

  // Any push can be the watched one
  assign u_fifo.u_formal_chk.watch = watch;

  // The bound checker's token check as immediate assertions, because Yosys
  // checks a clocked assertion one cycle late. The proof deletes the
  // checker's own copies.
  always_comb begin
    if (started && !rst) begin
      a_count : assert (u_fifo.u_formal_chk.count_ok);
      a_empty : assert (u_fifo.u_formal_chk.empty_ok);
      a_full : assert (u_fifo.u_formal_chk.full_ok);
      a_token_inside : assert (u_fifo.u_formal_chk.token_inside_ok);
      a_token_at_head : assert (u_fifo.u_formal_chk.token_at_head_ok);
    end
  end

endmodule
