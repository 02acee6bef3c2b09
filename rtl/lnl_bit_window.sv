// Bit window between the stream FIFO and the Huffman decoder. We keep 128 bits
// in a circular buffer with a read pointer and a count, append a whole stream
// word whenever it fits, and show the decoder the next 64 bits rotated down to
// bit 0. The rotate runs from registered state only, so the decoder's consume
// arrives late and feeds nothing but the pointer and count adders.
module lnl_bit_window
  import lnl_pkg::*;
#(
    parameter int unsigned WORD_W = 16
) (
    input logic                clk,
    input logic                rst,
          lnl_session_if.unit  session,
          lnl_word_if.sink     words,
          lnl_window_if.window window
);

  localparam int unsigned WINDOW_BITS = LNL_WINDOW_BITS;
  localparam int unsigned VIEW_BITS = LNL_WINDOW_VIEW;
  localparam int unsigned POINTER_W = $clog2(WINDOW_BITS);
  localparam int unsigned SPAN_W = POINTER_W + 1;
  localparam int unsigned COUNT_W = LNL_WINDOW_CNT_W;
  localparam logic [COUNT_W-1:0] ROOM_LIMIT = COUNT_W'(WINDOW_BITS - WORD_W);
  localparam logic [COUNT_W-1:0] WORD_BITS = COUNT_W'(WORD_W);
  localparam logic [POINTER_W-1:0] WORD_STEP = POINTER_W'(WORD_W);

  if (WORD_W > VIEW_BITS || WORD_W == 0) begin : g_word_width_check
    $error("lnl_bit_window: WORD_W must be 1 to 64");
  end

  logic [  WINDOW_BITS-1:0] buffer;
  logic [    POINTER_W-1:0] read_ptr;
  logic [    POINTER_W-1:0] write_ptr;
  logic [      COUNT_W-1:0] count;
  logic                     accept;

  logic [  WINDOW_BITS-1:0] word_placed;
  logic [  WINDOW_BITS-1:0] word_lanes;
  logic [2*WINDOW_BITS-1:0] data_twice;
  logic [2*WINDOW_BITS-1:0] lanes_twice;
  logic [       SPAN_W-1:0] place_base;
  logic [2*WINDOW_BITS-1:0] buffer_twice;
  logic [    VIEW_BITS-1:0] view;
  logic [    VIEW_BITS-1:0] view_valid;

  // Word intake
  assign words.ready = !rst && !session.start && (count <= ROOM_LIMIT);
  assign accept      = words.valid && words.ready;

  // Rotate the incoming word up to the write pointer
  assign data_twice  = {2{WINDOW_BITS'(words.data)}};
  assign lanes_twice = {2{WINDOW_BITS'({WORD_W{1'b1}})}};
  assign place_base  = SPAN_W'(WINDOW_BITS) - SPAN_W'(write_ptr);
  assign word_placed = data_twice[place_base+:WINDOW_BITS];
  assign word_lanes  = lanes_twice[place_base+:WINDOW_BITS];

  // Buffer bits are data, qualified by count
  always_ff @(posedge clk) begin
    if (accept) begin
      buffer <= (buffer & ~word_lanes) | (word_placed & word_lanes);
    end
  end

  // Pointers and count
  always_ff @(posedge clk) begin
    if (rst || session.start) begin
      read_ptr  <= '0;
      write_ptr <= '0;
      count     <= '0;
    end else begin
      read_ptr <= read_ptr + POINTER_W'(window.consume);
      if (accept) begin
        write_ptr <= write_ptr + WORD_STEP;
      end
      count <= count + (accept ? WORD_BITS : '0) - COUNT_W'(window.consume);
    end
  end

  // Decoder view
  assign buffer_twice = {buffer, buffer};
  assign view = buffer_twice[SPAN_W'(read_ptr)+:VIEW_BITS];

  for (genvar i = 0; i < VIEW_BITS; i++) begin : g_view_valid
    assign view_valid[i] = (count > COUNT_W'(i));
  end

  assign window.bits  = view & view_valid;
  assign window.count = count;

endmodule
