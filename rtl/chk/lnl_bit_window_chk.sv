// Bound checker of the bit window
module lnl_bit_window_chk
  import lnl_pkg::*;
#(
    parameter int unsigned WORD_W = 16
) (
    input logic                        clk,
    input logic                        rst,
    input logic                        start,
    input logic                        words_valid,
    input logic                        words_ready,
    input logic [LNL_WINDOW_CNT_W-1:0] count,
    input logic [   LNL_CONSUME_W-1:0] consume,
    input logic [ LNL_WINDOW_VIEW-1:0] bits
);

  localparam int unsigned ROOM_LIMIT = LNL_WINDOW_BITS - WORD_W;

  logic                        accept;
  logic [LNL_WINDOW_CNT_W-1:0] added;
  logic [ LNL_WINDOW_VIEW-1:0] beyond_count;

  assign accept = words_valid && words_ready;
  assign added = accept ? LNL_WINDOW_CNT_W'(WORD_W) : '0;
  assign beyond_count = (count >= LNL_WINDOW_CNT_W'(LNL_WINDOW_VIEW)) ? '0 : bits >> count;

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst);

  // Count bounds
  count_range :
  assert property (count <= LNL_WINDOW_CNT_W'(LNL_WINDOW_BITS));
  consume_range :
  assert property (LNL_WINDOW_CNT_W'(consume) <= count && consume <= LNL_CONSUME_W'(LNL_WINDOW_VIEW));
  count_step :
  assert property (!start |=> count == $past(
      count
  ) + $past(
      added
  ) - LNL_WINDOW_CNT_W'($past(
      consume
  )));
  cleared :
  assert property (start |=> count == '0);
  cleared_by_reset :
  assert property (disable iff (1'b0) rst |=> count == '0);

  // Word intake
  ready_rule :
  assert property (words_ready == (!start && count <= LNL_WINDOW_CNT_W'(ROOM_LIMIT)));
  no_intake_in_reset :
  assert property (disable iff (1'b0) rst |-> !words_ready);

  // Zero padding
  padding_zero :
  assert property (beyond_count == '0);

endmodule

bind lnl_bit_window lnl_bit_window_chk #(
    .WORD_W(WORD_W)
) u_chk (
    .clk        (clk),
    .rst        (rst),
    .start      (session.start),
    .words_valid(words.valid),
    .words_ready(words.ready),
    .count      (window.count),
    .consume    (window.consume),
    .bits       (window.bits)
);
