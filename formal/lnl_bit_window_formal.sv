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

  // Any bit can be the watched one
  assign u_window.u_formal_chk.watch      = watch;
  assign u_window.u_formal_chk.watch_lane = watch_lane;
  assign u_window.u_formal_chk.watch_bit  = watch_bit;

  // Words the window can take, modelled here, and the bound checker's bit
  // count, watched bit and stream pointer
  localparam int unsigned PointerW = 16;

  logic [LNL_LANE_CNT_W-1:0] room;
  logic [LNL_LANE_CNT_W-1:0] moved;
  logic [        CountW-1:0] model_count;
  logic                      tracking;
  logic [        CountW-1:0] distance;
  logic                      token;
  logic [      PointerW-1:0] token_offset;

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

  assign moved        = (avail < room) ? avail : room;
  assign model_count  = u_window.u_formal_chk.model_count;
  assign tracking     = u_window.u_formal_chk.tracking;
  assign distance     = u_window.u_formal_chk.distance;
  assign token        = u_window.u_formal_chk.token;
  assign token_offset = u_window.u_formal_chk.token_offset;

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

  // Window internals that make the argument inductive
  always_comb begin
    if (started && !rst) begin
      a_token_stored : assert (!tracking || (u_window.buffer[distance[6:0]] == token));
      a_padding_stored : assert ((u_window.buffer >> model_count) == '0);
      a_count_range : assert (model_count <= CountW'(LNL_WINDOW_BITS));
      a_pointer_distance : assert (!tracking || (token_offset == PointerW'(distance)));
    end
  end

  // The bound checker's properties as immediate assertions, because Yosys
  // checks a clocked assertion one cycle late. The proof deletes the
  // checker's own copies. The checker counts the words the window says it
  // moved, so the count model here checks them.
  always_comb begin
    if (started && !rst) begin
      a_moved : assert (u_window.moved == moved);
      a_count : assert (u_window.u_formal_chk.count_ok);
      a_room : assert (words.room == room);
      a_token_inside : assert (u_window.u_formal_chk.token_inside_ok);
      a_token_in_view : assert (u_window.u_formal_chk.token_in_view_ok);
      a_padding :
      assert ((model_count >= CountW'(LNL_WINDOW_VIEW)) || ((window.bits >> model_count) == '0));
      // The window holds exactly the bits between the pointer and the delivered
      // count, and view bit n is stream bit pointer + n
      a_pointer_count : assert (u_window.u_formal_chk.pointer_count_ok);
      a_pointer_view : assert (u_window.u_formal_chk.pointer_view_ok);
    end
  end

endmodule
