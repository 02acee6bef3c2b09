// Stream order through lnl_bit_window with one watched bit
module lnl_bit_window_formal
  import lnl_pkg::*;
#(
    parameter int unsigned WORD_W     = 16,
    parameter int unsigned WORD_LANES = 4
) (
    input logic                                  clk,
    input logic                                  rst,
    input logic                                  start,
    input logic                                  hold,
    input logic [LNL_LANE_CNT_W-1:0]             avail,
    input logic [    WORD_LANES-1:0][WORD_W-1:0] data,
    input logic [ LNL_CONSUME_W-1:0]             consume,
    input logic                                  watch,
    input logic [               1:0]             watch_lane,
    input logic [               5:0]             watch_bit
);

  localparam int unsigned CountW = LNL_WINDOW_CNT_W;

  lnl_session_if session ();
  lnl_word_if #(
      .WIDTH(WORD_W),
      .LANES(WORD_LANES)
  ) words ();
  lnl_window_if window ();

  assign session.start          = start;
  assign session.phase          = '0;
  assign session.armed          = 1'b0;
  assign session.running        = 1'b0;
  assign session.stop           = 1'b0;
  assign session.ended          = 1'b0;
  assign session.lbist_active   = 1'b0;
  assign session.lbist_patterns = '0;
  assign session.lbist_only     = 1'b0;
  assign session.lbist_geometry = '0;
  assign words.avail            = avail;
  assign words.data             = data;
  assign window.consume         = consume;
  assign window.consume_sel     = (LNL_WINDOW_VIEW + 1)'(1) << consume;
  assign window.starved         = 1'b0;

  lnl_bit_window #(
      .WORD_W    (WORD_W),
      .WORD_LANES(WORD_LANES)
  ) u_window (
      .clk    (clk),
      .rst    (rst),
      .session(session.unit),
      .hold   (hold),
      .words  (words.sink),
      .window (window.window)
  );

  // Reset first
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Bit count model and one watched bit
  logic [LNL_LANE_CNT_W-1:0] room;
  logic [LNL_LANE_CNT_W-1:0] moved;
  logic [        CountW-1:0] model_count;
  logic                      tracking;
  logic [        CountW-1:0] distance;
  logic                      token;
  logic                      catch_token;
  logic [        CountW-1:0] distance_in;

  always_comb begin
    room = '0;
    for (int n = 1; n <= WORD_LANES; n++) begin
      if (int'(model_count) + n * WORD_W <= LNL_WINDOW_BITS) begin
        room = LNL_LANE_CNT_W'(n);
      end
    end
    if (rst || start || hold) begin
      room = '0;
    end
  end

  assign moved = (avail < room) ? avail : room;
  assign catch_token = !tracking && watch && (LNL_LANE_CNT_W'(watch_lane) < moved);
  assign distance_in = model_count + CountW'(watch_lane) * CountW'(WORD_W) + CountW'(watch_bit)
      - CountW'(consume);

  // The decoder consumes at most the view and at most the valid bits
  always_comb begin
    if (!started) begin
      assume (rst);
    end
    assume (avail <= LNL_LANE_CNT_W'(WORD_LANES));
    assume (consume <= LNL_CONSUME_W'(LNL_WINDOW_VIEW));
    assume (CountW'(consume) <= model_count);
    assume (32'(watch_bit) < WORD_W);
    assume (32'(watch_lane) < WORD_LANES);
  end

  always_ff @(posedge clk) begin
    if (rst || start) begin
      model_count <= '0;
      tracking    <= 1'b0;
      distance    <= '0;
    end else begin
      model_count <= model_count + CountW'(moved) * CountW'(WORD_W) - CountW'(consume);
      if (tracking) begin
        tracking <= (CountW'(consume) <= distance);
        distance <= distance - CountW'(consume);
      end else if (catch_token) begin
        tracking <= 1'b1;
        distance <= distance_in;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (catch_token) begin
      token <= data[watch_lane][watch_bit];
    end
  end

  // Stream pointer: bits delivered to the window and bits the decoder took,
  // counted from the session start, with the watched bit's stream position
  localparam int unsigned PointerW = 16;

  logic [PointerW-1:0] delivered;
  logic [PointerW-1:0] pointer;
  logic [PointerW-1:0] token_position;
  logic [PointerW-1:0] token_offset;

  assign token_offset = token_position - pointer;

  always_ff @(posedge clk) begin
    if (rst || start) begin
      delivered <= '0;
      pointer   <= '0;
    end else begin
      delivered <= delivered + PointerW'(moved) * PointerW'(WORD_W);
      pointer   <= pointer + PointerW'(consume);
    end
    if (!tracking && catch_token) begin
      token_position <= delivered + PointerW'(watch_lane) * PointerW'(WORD_W) +
          PointerW'(watch_bit);
    end
  end

  // Window internals that make the argument inductive
  always_comb begin
    if (started && !rst) begin
      a_token_stored : assert (!tracking || (u_window.buffer[distance[6:0]] == token));
      a_padding_stored : assert ((u_window.buffer >> model_count) == '0);
      a_count_range : assert (model_count <= CountW'(LNL_WINDOW_BITS));
      a_pointer_distance : assert (!tracking || (token_offset == PointerW'(distance)));
    end
  end

  always_comb begin
    if (started && !rst) begin
      a_count : assert (window.count == model_count);
      a_room : assert (words.room == room);
      a_token_inside : assert (!tracking || (distance < model_count));
      a_token_in_view :
      assert (!tracking || (distance >= CountW'(LNL_WINDOW_VIEW))
          || (window.bits[distance[5:0]] == token));
      a_padding :
      assert ((model_count >= CountW'(LNL_WINDOW_VIEW)) || ((window.bits >> model_count) == '0));
      // The window holds exactly the bits between the pointer and the delivered
      // count, and view bit n is stream bit pointer + n
      a_pointer_count : assert (PointerW'(window.count) == delivered - pointer);
      a_pointer_view :
      assert (!tracking || (token_offset >= PointerW'(LNL_WINDOW_VIEW))
          || (window.bits[token_offset[5:0]] == token));
    end
  end

endmodule
