// Bound checker of the tester ingress
module lnl_tester_ingress_chk
  import lnl_pkg::*;
(
    input logic                             clk,
    input logic                             rst,
    input logic [          LNL_PHASE_W-1:0] phase,
    input logic                             armed,
    input logic                             running,
    input logic                             start,
    input logic [         LNL_CHANNELS-1:0] channel_word,
    input logic                             sync_hit,
    input logic                             fifo_push,
    input logic                             fifo_pop,
    input logic                             fifo_full,
    input logic                             fifo_empty,
    input logic [LNL_STREAM_FIFO_CNT_W-1:0] fifo_count,
    input logic                             words_valid,
    input logic                             words_ready,
    input logic [         LNL_CHANNELS-1:0] words_data
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst);

  // Stream FIFO
  fifo_push_not_full :
  assert property (fifo_push |-> !fifo_full);
  fifo_pop_not_empty :
  assert property (fifo_pop |-> !fifo_empty);
  fifo_count_range :
  assert property (fifo_count <= LNL_STREAM_FIFO_CNT_W'(LNL_STREAM_FIFO_DEPTH));
  fifo_push_phase :
  assert property (fifo_push |-> phase == LNL_PHASE_PULSE);
  fifo_cleared :
  assert property (start |=> fifo_empty);

  // Sync word
  sync_hit_when_armed :
  assert property (sync_hit |-> armed && !running && phase == LNL_PHASE_PULSE);
  sync_hit_word :
  assert property (sync_hit |-> channel_word == LNL_SYNC_WORD);

  // Word handshake
  words_valid_held :
  assert property (words_valid && !words_ready && !start |=> words_valid && $stable(words_data));

  // Reset
  no_sample_in_reset :
  assert property (disable iff (1'b0) rst |=> $stable(channel_word));
  no_word_in_reset :
  assert property (disable iff (1'b0) rst |-> !words_valid && !sync_hit);
  empty_after_reset :
  assert property (disable iff (1'b0) rst |=> !words_valid);

endmodule

bind lnl_tester_ingress lnl_tester_ingress_chk u_chk (
    .clk         (clk),
    .rst         (rst),
    .phase       (session.phase),
    .armed       (session.armed),
    .running     (session.running),
    .start       (session.start),
    .channel_word(channel_word),
    .sync_hit    (sync_hit),
    .fifo_push   (fifo_push),
    .fifo_pop    (fifo_pop),
    .fifo_full   (fifo_full),
    .fifo_empty  (fifo_empty),
    .fifo_count  (fifo_count),
    .words_valid (words.valid),
    .words_ready (words.ready),
    .words_data  (words.data)
);
