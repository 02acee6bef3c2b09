// lnl_rf_fifo against lnl_fifo fed with the same inputs
module lnl_rf_fifo_chk #(
    parameter  int unsigned WIDTH   = 64,
    parameter  int unsigned DEPTH   = 64,
    localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst,
    input logic               clear,
    input logic               push,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop,
    input logic [  WIDTH-1:0] head,
    input logic [  WIDTH-1:0] next,
    input logic               empty,
    input logic               full,
    input logic [COUNT_W-1:0] count,
    input logic               late_valid,
    input logic               store_write,
    input logic [ ADDR_W-1:0] write_ptr,
    input logic [ ADDR_W-1:0] fetch_addr,
    input logic [COUNT_W-1:0] slot
);

  logic [  WIDTH-1:0] ref_head;
  logic [  WIDTH-1:0] ref_next;
  logic               ref_empty;
  logic               ref_full;
  logic [COUNT_W-1:0] ref_count;
  // The reference's write pointer has no counterpart
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ ADDR_W-1:0] ref_write_ptr;
  /* verilator lint_on UNUSEDSIGNAL */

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

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst); a_same_count :
  assert property (count == ref_count);

  a_same_empty :
  assert property (empty == ref_empty);

  a_same_full :
  assert property (full == ref_full);

  a_same_head :
  assert property (!ref_empty |-> head == ref_head);

  a_same_next :
  assert property ((ref_count >= COUNT_W'(2)) |-> next == ref_next);

  // The late entry is the third of exactly three
  a_late_third :
  assert property (late_valid |-> count == COUNT_W'(3));

  // Only the entry right behind next is written in the cycle that fetches it
  a_store_not_fetched :
  assert property ((store_write && slot != COUNT_W'(2)) |-> write_ptr != fetch_addr);

endmodule

bind lnl_rf_fifo lnl_rf_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_rf_fifo_chk (
    .clk        (clk),
    .rst        (rst),
    .clear      (clear),
    .push       (push),
    .push_data  (push_data),
    .pop        (pop),
    .head       (head),
    .next       (next),
    .empty      (empty),
    .full       (full),
    .count      (count),
    .late_valid (late_valid),
    .store_write(do_push && (slot >= FETCH_SLOT)),
    .write_ptr  (write_ptr),
    .fetch_addr (fetch_addr),
    .slot       (slot)
);
