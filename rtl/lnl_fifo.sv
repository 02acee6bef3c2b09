// Synchronous FIFO on lnl_storage with a registered count. A push into a full
// FIFO and a pop from an empty one are ignored; the bound checker flags both.
module lnl_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst,
    input  logic               clear,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic [  WIDTH-1:0] head,
    output logic [  WIDTH-1:0] next,
    output logic               empty,
    output logic               full,
    output logic [COUNT_W-1:0] count,
    output logic [ ADDR_W-1:0] write_ptr
);

  localparam logic [ADDR_W-1:0] LAST = ADDR_W'(DEPTH - 1);

  logic [ADDR_W-1:0] read_ptr;
  logic [ADDR_W-1:0] next_ptr;
  logic              do_push;
  logic              do_pop;

  assign empty   = (count == '0);
  assign full    = (count == COUNT_W'(DEPTH));
  assign do_push = push && !full;
  assign do_pop  = pop && !empty;

  lnl_storage #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_storage (
      .clk       (clk),
      .write     (do_push),
      .write_addr(write_ptr),
      .write_data(push_data),
      .read_addr (read_ptr),
      .read_data (head)
  );

  // Entry behind the head, valid from two entries on. The second port's copy
  // of the array is removed by synthesis wherever next is left unread.
  assign next_ptr = (read_ptr == LAST) ? '0 : read_ptr + 1'b1;

  lnl_storage #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_next_storage (
      .clk       (clk),
      .write     (do_push),
      .write_addr(write_ptr),
      .write_data(push_data),
      .read_addr (next_ptr),
      .read_data (next)
  );

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (do_push) begin
        write_ptr <= (write_ptr == LAST) ? '0 : write_ptr + 1'b1;
      end
      if (do_pop) begin
        read_ptr <= next_ptr;
      end
      count <= count + COUNT_W'(do_push) - COUNT_W'(do_pop);
    end
  end

endmodule
