// Glitch freedom of a clock gate
module lnl_clock_gate_formal_chk (
    input logic clk,
    input logic enable,
    input logic gclk
);

  logic enable_at_rise;

  // The first falling edge can come at time zero, before any rising edge
  bit   rise_seen = 1'b0;

  // The latch closes at the rising edge
  always_ff @(posedge clk) begin
    enable_at_rise <= enable;
    rise_seen      <= 1'b1;
  end

  // Sampled at clk edges, so each property sees the phase that ends there
  a_low_with_clk :
  assert property (@(posedge clk) !gclk);
  a_held_while_high :
  assert property (@(negedge clk) disable iff (!rise_seen) gclk == enable_at_rise);

endmodule

bind lnl_clock_gate lnl_clock_gate_formal_chk u_formal_chk (
    .clk   (clk),
    .enable(enable),
    .gclk  (gclk)
);
