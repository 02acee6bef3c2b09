// Failure log invariants
module lnl_fail_log_chk
  import lnl_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst,
    input logic                                     clear,
    input logic                                     push,
    input lnl_fail_entry_t                          push_entry,
    input logic                                     fifo_push,
    input logic                                     fifo_pop,
    input logic                                     full,
    input logic                                     empty,
    input lnl_fail_entry_t                          head,
    input logic            [LNL_FAIL_LOG_CNT_W-1:0] count,
    input logic                                     overflow,
    input logic            [                  15:0] dropped
);

  // FIFO handshake
  a_no_push_full :
  assert property (@(posedge clk) disable iff (rst) fifo_push |-> !full);
  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (rst) fifo_pop |-> !empty);
  a_count_bound :
  assert property (@(posedge clk) disable iff (rst)
    count <= LNL_FAIL_LOG_CNT_W'(LNL_FAIL_LOG_DEPTH));

  // Every field of an entry pushed into an empty log reaches the head
  a_entry_to_head :
  assert property (@(posedge clk) disable iff (rst)
    fifo_push && empty && !clear |=> !empty && head == $past(
      push_entry
  ));

  // Overflow bookkeeping
  a_drop_counted :
  assert property (@(posedge clk) disable iff (rst)
    push && full && !clear |=> overflow && (dropped != '0));
  a_overflow_sticky :
  assert property (@(posedge clk) disable iff (rst) overflow && !clear |=> overflow);
  a_dropped_saturates :
  assert property (@(posedge clk) disable iff (rst) (dropped == '1) && !clear |=> dropped == '1);
  a_clear_empties :
  assert property (@(posedge clk) disable iff (rst)
    clear |=> empty && !overflow && (dropped == '0));

  // Coverage
  c_full :
  cover property (@(posedge clk) disable iff (rst) full);

  c_dropped :
  cover property (@(posedge clk) disable iff (rst) push && full && !clear);

  c_push_and_pop :
  cover property (@(posedge clk) disable iff (rst) fifo_push && fifo_pop);

  c_diagnosis_entry_head :
  cover property (@(posedge clk) disable iff (rst) !empty && head.diagnose && head.pass != '0);

  c_clear_with_entries :
  cover property (@(posedge clk) disable iff (rst) clear && !empty);

endmodule

bind lnl_fail_log lnl_fail_log_chk u_lnl_fail_log_chk (
    .clk       (clk),
    .rst       (rst),
    .clear     (clear),
    .push      (push),
    .push_entry(push_entry),
    .fifo_push (fifo_push),
    .fifo_pop  (fifo_pop),
    .full      (full),
    .empty     (empty),
    .head      (head),
    .count     (count),
    .overflow  (overflow),
    .dropped   (dropped)
);
