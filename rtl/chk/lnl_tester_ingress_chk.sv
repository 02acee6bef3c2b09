// Bound checker of the tester ingress
module lnl_tester_ingress_chk
  import lnl_pkg::*;
(
    input logic                                               clk,
    input logic                                               rst,
    input logic [          LNL_PHASE_W-1:0]                   phase,
    input logic                                               armed,
    input logic                                               running,
    input logic                                               start,
    input logic                                               lbist_only,
    input logic [         LNL_CHANNELS-1:0]                   channel_word,
    input logic                                               sync_hit,
    input logic                                               fifo_push,
    input logic                                               fifo_full,
    input logic                                               dropped,
    input logic [LNL_STREAM_FIFO_CNT_W-1:0]                   fifo_count,
    input logic [       LNL_LANE_CNT_W-1:0]                   avail,
    input logic [       LNL_LANE_CNT_W-1:0]                   room,
    input logic [       LNL_LANE_CNT_W-1:0]                   popped,
    input logic [   LNL_WORD_LANES_MAX-1:0][LNL_CHANNELS-1:0] data,
    input logic                                               store_write,
    input logic [                      4:0]                   store_row,
    input logic [                      4:0]                   fetch_addr,
    input logic [                      5:0]                   push_row,
    input logic                                               row_done
);

  localparam int unsigned COUNT_W = LNL_STREAM_FIFO_CNT_W;
  localparam int unsigned LANES = LNL_WORD_LANES_MAX;

  logic [LNL_LANE_CNT_W-1:0] avail_rule;

  assign avail_rule = (fifo_count >= COUNT_W'(LANES)) ? LNL_LANE_CNT_W'(LANES) :
      LNL_LANE_CNT_W'(fifo_count);

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst);

  // Stream FIFO
  a_push_not_full :
  assert property (fifo_push |-> !fifo_full);
  a_count_range :
  assert property (fifo_count <= COUNT_W'(LNL_STREAM_FIFO_DEPTH));
  a_push_phase :
  assert property (fifo_push |-> phase == LNL_PHASE_PULSE);
  a_count_step :
  assert property (!start |=> fifo_count == $past(
      fifo_count
  ) + COUNT_W'($past(
      fifo_push
  )) - COUNT_W'($past(
      popped
  )));
  a_cleared :
  assert property (start |=> fifo_count == '0);

  // Word hand-over
  a_avail_rule :
  assert property (avail == avail_rule);
  a_popped_rule :
  assert property (popped == ((avail < room) ? avail : room));
  a_lanes_held :
  assert property (avail != '0 && room == '0 && !fifo_push && !start |=> data[0] == $past(data[0]));
  a_lanes_advance :
  assert property (avail == LNL_LANE_CNT_W'(LANES) && popped == LNL_LANE_CNT_W'(1) && !start
                   |=> data[0] == $past(
      data[1]
  ) && data[2] == $past(
      data[3]
  ));

  // Sync word
  a_sync_hit_when_armed :
  assert property (sync_hit |-> armed && !running && phase == LNL_PHASE_PULSE);
  a_sync_hit_word :
  assert property (sync_hit |-> channel_word == LNL_SYNC_WORD);

  // Reset
  a_no_sample_in_reset :
  assert property (disable iff (1'b0) rst |=> $stable(channel_word));
  a_no_word_in_reset :
  assert property (disable iff (1'b0) rst |-> avail == '0 && !sync_hit);
  a_empty_after_reset :
  assert property (disable iff (1'b0) rst |=> fifo_count == '0);

  // LBIST-only session. No tick is banked, and the FIFO stays empty from its
  // clear in cycle S.
  a_lbist_only_no_tick :
  assert property (lbist_only |-> !fifo_push && !dropped);
  a_lbist_only_no_word :
  assert property (running && lbist_only |-> avail == '0);
  c_lbist_only_tick :
  cover property (running && lbist_only && phase == LNL_PHASE_PULSE);

  // Coverage
  c_full_tick_dropped :
  cover property (dropped);

  // Macro rows. A word written into the row being fetched reaches the next
  // row through the late register, never through the macro's read.
  a_store_not_fetched :
  assert property ((store_write && push_row != 6'd2) |-> store_row != fetch_addr);
  a_push_row_range :
  assert property (fifo_push |-> push_row <= 6'd32);
  c_late_merge :
  cover property (fifo_push && push_row == 6'd2 ##1 row_done);

  c_four_words_moved :
  cover property (popped == LNL_LANE_CNT_W'(LANES));

endmodule

bind lnl_tester_ingress lnl_tester_ingress_chk u_chk (
    .clk         (clk),
    .rst         (rst),
    .phase       (session.phase),
    .armed       (session.armed),
    .running     (session.running),
    .start       (session.start),
    .lbist_only  (session.lbist_only),
    .channel_word(channel_word),
    .sync_hit    (sync_hit),
    .fifo_push   (fifo_push),
    .fifo_full   (fifo_full),
    .dropped     (dropped),
    .fifo_count  (fifo_count),
    .avail       (words.avail),
    .room        (words.room),
    .popped      (popped),
    .data        (words.data),
    .store_write (fifo_push && (push_row >= FETCH_ROW)),
    .store_row   (write_ptr[PTR_W-1:LANE_W]),
    .fetch_addr  (fetch_addr),
    .push_row    (push_row),
    .row_done    (row_done)
);
