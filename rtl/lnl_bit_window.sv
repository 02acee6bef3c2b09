// Bit window between the stream FIFO and the Huffman decoder. We keep up to
// 128 bits in a register with the next stream bit in bit 0, so the decoder's
// view comes straight from flops. New words are placed above the held bits from
// registered state, and the decoder's late one-hot consume only drives the
// final shift and the count subtract.
module lnl_bit_window
  import lnl_pkg::*;
#(
    parameter int unsigned WORD_W     = 16,
    parameter int unsigned WORD_LANES = 4
) (
    input logic                clk,
    input logic                rst,
          lnl_session_if.unit  session,
    // Registered decode error: no word is taken while it is held
    input logic                hold,
          lnl_word_if.sink     words,
          lnl_window_if.window window
);

  localparam int unsigned WINDOW_BITS = LNL_WINDOW_BITS;
  localparam int unsigned VIEW_BITS = LNL_WINDOW_VIEW;
  localparam int unsigned COUNT_W = LNL_WINDOW_CNT_W;
  localparam int unsigned LANE_CNT_W = LNL_LANE_CNT_W;
  localparam int unsigned LANE_BITS = WORD_W * WORD_LANES;
  localparam int unsigned SHIFTS = VIEW_BITS + 1;

  if (WORD_W == 0 || WORD_W > VIEW_BITS || WORD_LANES == 0 ||
      WORD_LANES > LNL_WORD_LANES_MAX || LANE_BITS > WINDOW_BITS) begin : g_width_check
    $error("lnl_bit_window: WORD_W must be 1 to 64 and WORD_LANES 1 to 4");
  end

  logic [WINDOW_BITS-1:0] buffer;
  logic [    COUNT_W-1:0] count;

  logic [ LANE_CNT_W-1:0] room;
  logic [ LANE_CNT_W-1:0] moved;
  logic [  LANE_BITS-1:0] lane_data;
  logic [  LANE_BITS-1:0] lane_keep;
  logic [WINDOW_BITS-1:0] placed;
  logic [WINDOW_BITS-1:0] merged;
  logic [    COUNT_W-1:0] merged_count;
  logic [WINDOW_BITS-1:0] shifted;

  // Room in whole words from the registered count
  always_comb begin
    room = '0;
    for (int n = 1; n <= WORD_LANES; n++) begin
      if (count <= COUNT_W'(WINDOW_BITS - n * WORD_W)) begin
        room = LANE_CNT_W'(n);
      end
    end
  end

  assign words.room = (rst || session.start || hold) ? '0 : room;
  assign moved = (words.avail < words.room) ? words.avail : words.room;

  // Words moved this cycle, placed above the held bits
  for (genvar n = 0; n < WORD_LANES; n++) begin : g_lane
    assign lane_data[n*WORD_W+:WORD_W] = words.data[n];
    assign lane_keep[n*WORD_W+:WORD_W] = {WORD_W{moved > LANE_CNT_W'(n)}};
  end

  assign placed = WINDOW_BITS'(lane_data & lane_keep) << count;
  assign merged = buffer | placed;
  assign merged_count = count + COUNT_W'(moved) * COUNT_W'(WORD_W);

  // Consumed bits leave through a one-hot shift
  always_comb begin
    shifted = '0;
    for (int s = 0; s < SHIFTS; s++) begin
      shifted |= window.consume_sel[s] ? merged >> s : '0;
    end
  end

  // Bits at or past the count stay zero, so the buffer is cleared with it
  always_ff @(posedge clk) begin
    if (rst || session.start) begin
      buffer <= '0;
      count  <= '0;
    end else begin
      buffer <= shifted;
      count  <= merged_count - COUNT_W'(window.consume);
    end
  end

  assign window.bits  = buffer[VIEW_BITS-1:0];
  assign window.count = count;

endmodule
