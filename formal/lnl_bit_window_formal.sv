// Stream order through lnl_bit_window with one watched bit
module lnl_bit_window_formal
  import lnl_pkg::*;
#(
    parameter int unsigned WORD_W = 16
) (
    input logic                     clk,
    input logic                     rst,
    input logic                     start,
    input logic                     words_valid,
    input logic [       WORD_W-1:0] words_data,
    input logic [LNL_CONSUME_W-1:0] consume,
    input logic                     watch,
    input logic [              5:0] watch_bit
);

  localparam int unsigned CountW = LNL_WINDOW_CNT_W;
  localparam logic [CountW-1:0] RoomLimit = CountW'(LNL_WINDOW_BITS - WORD_W);

  lnl_session_if session ();
  lnl_word_if #(.WIDTH(WORD_W)) words ();
  lnl_window_if window ();

  assign session.start          = start;
  assign session.phase          = '0;
  assign session.armed          = 1'b0;
  assign session.running        = 1'b0;
  assign session.stop           = 1'b0;
  assign session.lbist_active   = 1'b0;
  assign session.lbist_patterns = '0;
  assign session.lbist_geometry = '0;
  assign words.valid            = words_valid;
  assign words.data             = words_data;
  assign window.consume         = consume;

  lnl_bit_window #(
      .WORD_W(WORD_W)
  ) u_window (
      .clk    (clk),
      .rst    (rst),
      .session(session.unit),
      .words  (words.sink),
      .window (window.window)
  );

  // Reset first
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Bit count model and one watched bit
  logic              accept;
  logic [CountW-1:0] model_count;
  logic              tracking;
  logic [CountW-1:0] distance;
  logic              token;
  logic [CountW-1:0] distance_in;

  assign accept = words_valid && words.ready;
  assign distance_in = model_count + CountW'(watch_bit) - CountW'(consume);

  // The decoder consumes at most the view and at most the valid bits
  always_comb begin
    if (!started) begin
      assume (rst);
    end
    assume (consume <= LNL_CONSUME_W'(LNL_WINDOW_VIEW));
    assume (CountW'(consume) <= model_count);
    assume (32'(watch_bit) < WORD_W);
  end

  always_ff @(posedge clk) begin
    if (rst || start) begin
      model_count <= '0;
      tracking    <= 1'b0;
      distance    <= '0;
    end else begin
      model_count <= model_count + (accept ? CountW'(WORD_W) : '0) - CountW'(consume);
      if (tracking) begin
        tracking <= (CountW'(consume) <= distance);
        distance <= distance - CountW'(consume);
      end else if (watch && accept) begin
        tracking <= 1'b1;
        distance <= distance_in;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!tracking && watch && accept) begin
      token <= words_data[watch_bit];
    end
  end

  // Window internals that make the token argument inductive
  localparam int unsigned PointerW = $clog2(LNL_WINDOW_BITS);

  logic [PointerW-1:0] token_ptr;

  assign token_ptr = u_window.read_ptr + PointerW'(distance);

  always_comb begin
    if (started && !rst) begin
      a_write_ptr : assert (u_window.write_ptr == u_window.read_ptr + PointerW'(model_count));
      a_token_stored : assert (!tracking || (u_window.buffer[token_ptr] == token));
      a_count_range : assert (model_count <= CountW'(LNL_WINDOW_BITS));
    end
  end

  always_comb begin
    if (started && !rst) begin
      a_count : assert (window.count == model_count);
      a_ready : assert (words.ready == (!start && (model_count <= RoomLimit)));
      a_token_inside : assert (!tracking || (distance < model_count));
      a_token_in_view :
      assert (!tracking || (distance >= CountW'(LNL_WINDOW_VIEW))
          || (window.bits[distance[5:0]] == token));
      a_padding :
      assert ((model_count >= CountW'(LNL_WINDOW_VIEW)) || ((window.bits >> model_count) == '0));
    end
  end

endmodule
