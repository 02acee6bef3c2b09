// Stream order through the bit window
module lnl_bit_window_formal_chk
  import lnl_pkg::*;
#(
    parameter int unsigned WORD_W     = 16,
    parameter int unsigned WORD_LANES = 4
) (
    input logic                                    clk,
    input logic                                    rst,
    input logic                                    start,
    input logic [  LNL_LANE_CNT_W-1:0]             moved,
    input logic [      WORD_LANES-1:0][WORD_W-1:0] data,
    input logic [LNL_WINDOW_CNT_W-1:0]             count,
    input logic [   LNL_CONSUME_W-1:0]             consume,
    input logic [ LNL_WINDOW_VIEW-1:0]             bits
);

  localparam int unsigned CountW = LNL_WINDOW_CNT_W;

  logic              watch;
  logic [       5:0] watch_bit;
  logic [       1:0] watch_lane;
  logic              catch_token;
  logic [CountW-1:0] model_count;
  logic              tracking;
  logic [CountW-1:0] distance;
  logic              token;
  logic [CountW-1:0] distance_in;

  // Watched lane and bit, picked by a small LFSR. A proof reads this file
  // with FORMAL defined and drives watch, watch_lane and watch_bit itself, so
  // that any bit can be watched.
`ifndef FORMAL
  logic [15:0] watch_lfsr;

  assign watch = watch_lfsr[0] && watch_lfsr[1];
  assign watch_bit = 6'(32'(watch_lfsr[15:10]) % WORD_W);
  assign watch_lane = 2'(32'(watch_lfsr[9:8]) % WORD_LANES);

  always_ff @(posedge clk) begin
    if (rst) begin
      watch_lfsr <= 16'h0001;
    end else begin
      watch_lfsr <= {
        watch_lfsr[14:0], watch_lfsr[15] ^ watch_lfsr[14] ^ watch_lfsr[12] ^ watch_lfsr[3]
      };
    end
  end
`endif

  assign catch_token = !tracking && watch && (LNL_LANE_CNT_W'(watch_lane) < moved);
  assign distance_in = model_count + CountW'(watch_lane) * CountW'(WORD_W) + CountW'(watch_bit)
      - CountW'(consume);

  // Bit count model and one watched bit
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
      token <= 1'(data[watch_lane] >> watch_bit);
    end
  end

  // Stream pointer: bits delivered and bits taken since the session start,
  // with the watched bit's stream position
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
    if (catch_token) begin
      token_position <= delivered + PointerW'(watch_lane) * PointerW'(WORD_W) +
          PointerW'(watch_bit);
    end
  end

  // Each property is one expression, which lnl_bit_window_formal also asserts
  logic count_ok;
  logic token_inside_ok;
  logic token_in_view_ok;
  logic pointer_count_ok;
  logic pointer_view_ok;

  assign count_ok = (count == model_count);
  assign token_inside_ok = !tracking || (distance < model_count);
  assign token_in_view_ok = !tracking || (distance >= CountW'(LNL_WINDOW_VIEW))
      || (bits[distance[5:0]] == token);
  assign pointer_count_ok = (PointerW'(count) == delivered - pointer);
  assign pointer_view_ok = !tracking || (token_offset >= PointerW'(LNL_WINDOW_VIEW))
      || (bits[token_offset[5:0]] == token);

  a_count :
  assert property (@(posedge clk) disable iff (rst) count_ok);
  a_token_inside :
  assert property (@(posedge clk) disable iff (rst) token_inside_ok);
  a_token_in_view :
  assert property (@(posedge clk) disable iff (rst) token_in_view_ok);
  a_pointer_count :
  assert property (@(posedge clk) disable iff (rst) pointer_count_ok);
  a_pointer_view :
  assert property (@(posedge clk) disable iff (rst) pointer_view_ok);

endmodule

bind lnl_bit_window lnl_bit_window_formal_chk #(
    .WORD_W    (WORD_W),
    .WORD_LANES(WORD_LANES)
) u_formal_chk (
    .clk    (clk),
    .rst    (rst),
    .start  (session.start),
    .moved  (moved),
    .data   (words.data),
    .count  (window.count),
    .consume(window.consume),
    .bits   (window.bits)
);
