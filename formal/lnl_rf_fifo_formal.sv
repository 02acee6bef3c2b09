// Miter of lnl_rf_fifo and lnl_fifo on the same inputs, at a small depth
module lnl_rf_fifo_formal #(
    parameter  int unsigned WIDTH   = 2,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst,
    input logic             clear,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop
);

  logic [  WIDTH-1:0] head;
  logic [  WIDTH-1:0] next;
  logic               empty;
  logic               full;
  logic [COUNT_W-1:0] count;

  lnl_rf_fifo #(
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
      .next     (next),
      .empty    (empty),
      .full     (full),
      .count    (count)
  );

  logic [  WIDTH-1:0] ref_head;
  logic [  WIDTH-1:0] ref_next;
  logic               ref_empty;
  logic               ref_full;
  logic [COUNT_W-1:0] ref_count;
  logic [ ADDR_W-1:0] ref_write_ptr;

  lnl_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_reference (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .head     (ref_head),
      .next     (ref_next),
      .empty    (ref_empty),
      .full     (ref_full),
      .count    (ref_count),
      .write_ptr(ref_write_ptr)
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

  always_comb begin
    if (started && !rst) begin
      a_same_count : assert (count == ref_count);
      a_same_empty : assert (empty == ref_empty);
      a_same_full : assert (full == ref_full);
      a_same_head : assert (ref_empty || (head == ref_head));
      a_same_next : assert ((ref_count < COUNT_W'(2)) || (next == ref_next));
    end
  end

endmodule
