// Stream order through the bit window
module lnl_bit_window_formal_chk
  import lnl_pkg::*;
#(
    parameter int unsigned WORD_W = 16
) (
    input logic                        clk,
    input logic                        rst,
    input logic                        start,
    input logic                        words_valid,
    input logic                        words_ready,
    input logic [          WORD_W-1:0] words_data,
    input logic [LNL_WINDOW_CNT_W-1:0] count,
    input logic [   LNL_CONSUME_W-1:0] consume,
    input logic [ LNL_WINDOW_VIEW-1:0] bits
);

  localparam int unsigned CountW = LNL_WINDOW_CNT_W;

  logic [      15:0] watch_lfsr;
  logic              watch;
  logic [       5:0] watch_bit;
  logic              accept;
  logic [CountW-1:0] model_count;
  logic              tracking;
  logic [CountW-1:0] distance;
  logic              token;
  logic [CountW-1:0] distance_in;

  assign watch       = watch_lfsr[0] && watch_lfsr[1];
  assign watch_bit   = 6'(32'(watch_lfsr[15:10]) % WORD_W);
  assign accept      = words_valid && words_ready;
  assign distance_in = model_count + CountW'(watch_bit) - CountW'(consume);

  // Watched word and bit, picked by a small LFSR
  always_ff @(posedge clk) begin
    if (rst) begin
      watch_lfsr <= 16'h0001;
    end else begin
      watch_lfsr <= {
        watch_lfsr[14:0], watch_lfsr[15] ^ watch_lfsr[14] ^ watch_lfsr[12] ^ watch_lfsr[3]
      };
    end
  end

  // Bit count model and one watched bit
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

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst); a_count :
  assert property (count == model_count);
  a_token_inside :
  assert property (tracking |-> distance < model_count);
  a_token_in_view :
  assert property ((tracking && distance < CountW'(LNL_WINDOW_VIEW))
      |-> bits[distance[5:0]] == token);

endmodule

bind lnl_bit_window lnl_bit_window_formal_chk #(
    .WORD_W(WORD_W)
) u_formal_chk (
    .clk        (clk),
    .rst        (rst),
    .start      (session.start),
    .words_valid(words.valid),
    .words_ready(words.ready),
    .words_data (words.data),
    .count      (window.count),
    .consume    (window.consume),
    .bits       (window.bits)
);
