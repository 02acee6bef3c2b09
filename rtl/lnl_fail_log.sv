// Failure log: a 16-entry FIFO of response mismatches that keeps the oldest
// entries. A push into a full log is dropped, sets overflow and is counted.
module lnl_fail_log
  import lnl_pkg::*;
#(
    localparam int unsigned DROPPED_W = 16
) (
    input  logic                                     clk,
    input  logic                                     rst,
    input  logic                                     clear,
    input  logic                                     push,
    input  lnl_fail_entry_t                          push_entry,
    input  logic                                     pop,
    output logic                                     valid,
    output lnl_fail_entry_t                          head,
    output logic            [LNL_FAIL_LOG_CNT_W-1:0] count,
    output logic                                     overflow,
    output logic            [         DROPPED_W-1:0] dropped
);

  localparam int unsigned ENTRY_W = $bits(lnl_fail_entry_t);
  localparam int unsigned ADDR_W = $clog2(LNL_FAIL_LOG_DEPTH);

  logic               fifo_push;
  logic               fifo_pop;
  logic               empty;
  logic               full;
  logic [ENTRY_W-1:0] head_bits;
  // Write pointer is only needed by queues that address their entries
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ ADDR_W-1:0] write_ptr;
  /* verilator lint_on UNUSEDSIGNAL */

  // Full and empty guards
  assign fifo_push = push && !full;
  assign fifo_pop  = pop && !empty;

  lnl_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(LNL_FAIL_LOG_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear),
      .push     (fifo_push),
      .push_data(push_entry),
      .pop      (fifo_pop),
      .head     (head_bits),
      .next     (),
      .empty    (empty),
      .full     (full),
      .count    (count),
      .write_ptr(write_ptr)
  );

  assign valid = !empty;
  assign head  = lnl_fail_entry_t'(head_bits);

  // Overflow and dropped count
  always_ff @(posedge clk) begin
    if (rst || clear) begin
      overflow <= 1'b0;
      dropped  <= '0;
    end else if (push && full) begin
      overflow <= 1'b1;
      if (dropped != '1) begin
        dropped <= dropped + 1'b1;
      end
    end
  end

endmodule
