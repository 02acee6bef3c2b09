// Bound checker of the bit window
module lnl_bit_window_chk
  import lnl_pkg::*;
#(
    parameter int unsigned WORD_W     = 16,
    parameter int unsigned WORD_LANES = 4
) (
    input logic                        clk,
    input logic                        rst,
    input logic                        start,
    input logic                        hold,
    input logic [  LNL_LANE_CNT_W-1:0] avail,
    input logic [  LNL_LANE_CNT_W-1:0] room,
    input logic [  LNL_LANE_CNT_W-1:0] moved,
    input logic [LNL_WINDOW_CNT_W-1:0] count,
    input logic [   LNL_CONSUME_W-1:0] consume,
    input logic [   LNL_WINDOW_VIEW:0] consume_sel,
    input logic [ LNL_WINDOW_VIEW-1:0] bits,
    input logic [ LNL_WINDOW_BITS-1:0] buffer,
    input logic                        starved
);

  localparam int unsigned COUNT_W = LNL_WINDOW_CNT_W;

  logic [ LNL_LANE_CNT_W-1:0] room_rule;
  logic [        COUNT_W-1:0] added;
  logic [LNL_WINDOW_BITS-1:0] beyond_count;

  always_comb begin
    room_rule = '0;
    for (int n = 1; n <= WORD_LANES; n++) begin
      if (int'(count) + n * WORD_W <= LNL_WINDOW_BITS) begin
        room_rule = LNL_LANE_CNT_W'(n);
      end
    end
  end

  assign added = COUNT_W'(moved) * COUNT_W'(WORD_W);
  assign beyond_count = buffer >> count;

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst);

  // Count bounds
  a_count_range :
  assert property (count <= COUNT_W'(LNL_WINDOW_BITS));
  a_consume_range :
  assert property (COUNT_W'(consume) <= count && consume <= LNL_CONSUME_W'(LNL_WINDOW_VIEW));
  a_consume_one_hot :
  assert property ($onehot(consume_sel) && consume_sel[consume]);
  a_count_step :
  assert property (!start |=> count == $past(count) + $past(added) - COUNT_W'($past(consume)));
  a_cleared :
  assert property (start |=> count == '0 && buffer == '0);
  a_cleared_by_reset :
  assert property (disable iff (1'b0) rst |=> count == '0 && buffer == '0);

  // Word hand-over
  a_room_rule :
  assert property (room == ((start || hold) ? '0 : room_rule));
  a_hold_takes_nothing :
  assert property (hold |-> moved == '0);
  a_moved_rule :
  assert property (moved == ((avail < room) ? avail : room));
  a_no_intake_in_reset :
  assert property (disable iff (1'b0) rst |-> room == '0);

  // Zero padding, and the view is the buffer front
  a_padding_zero :
  assert property (beyond_count == '0);
  a_view_from_buffer :
  assert property (bits == buffer[LNL_WINDOW_VIEW-1:0]);

  // Coverage
  c_window_starved :
  cover property (starved);
  c_window_full :
  cover property (count == COUNT_W'(LNL_WINDOW_BITS));
  c_all_lanes_moved :
  cover property (moved == LNL_LANE_CNT_W'(WORD_LANES));
  c_held_with_words :
  cover property (hold && avail != '0 && room_rule != '0);

endmodule

bind lnl_bit_window lnl_bit_window_chk #(
    .WORD_W    (WORD_W),
    .WORD_LANES(WORD_LANES)
) u_chk (
    .clk        (clk),
    .rst        (rst),
    .start      (session.start),
    .hold       (hold),
    .avail      (words.avail),
    .room       (words.room),
    .moved      (moved),
    .count      (window.count),
    .consume    (window.consume),
    .consume_sel(window.consume_sel),
    .bits       (window.bits),
    .buffer     (buffer),
    .starved    (window.starved)
);
