// Glitch freedom of the capture clock gates with clk as a free input
module lnl_clock_gate_formal
  import lnl_pkg::*;
(
    input logic      clk,
    input logic      rst,
    input logic      gated,
    input logic      halt,
    input logic      shift,
    input logic      burst_start,
    input lnl_desc_t desc
);

  localparam int unsigned InputsW = 5 + LNL_DESC_W;

  lnl_capture_if cap ();

  logic [LNL_DOMAINS-1:0] domain_clk;
  logic [LNL_DOMAINS-1:0] enable;

  assign cap.gated       = gated;
  assign cap.halt        = halt;
  assign cap.shift       = shift;
  assign cap.burst_start = burst_start;
  assign cap.desc        = desc;

  lnl_capture_clock u_dut (
      .clk       (clk),
      .rst       (rst),
      .cap       (cap.clocks),
      .domain_clk(domain_clk)
  );

  assign enable = u_dut.gate_enable;

  // Previous solver step
  logic [    InputsW-1:0] inputs;
  logic [    InputsW-1:0] inputs_held;
  logic [LNL_DOMAINS-1:0] domain_clk_held;
  logic [LNL_DOMAINS-1:0] enable_held;
  logic                   clk_held;
  logic                   started;
  logic [           63:0] step_now;
  logic [           63:0] step_held;

  assign inputs = {rst, gated, halt, shift, burst_start, desc};
  assign step_now = 64'({1'b1, clk, enable, domain_clk, inputs});
  assign {started, clk_held, enable_held, domain_clk_held, inputs_held} =
      step_held[InputsW+2*LNL_DOMAINS+1:0];

  lnl_step_formal u_step (
      .now (step_now),
      .held(step_held)
  );

  // Sequencer outputs hold while clk is low
  always_comb begin
    if (started) begin
      assume (clk || (inputs == inputs_held));
    end
  end

  // A gated clock is low while clk is low, takes at the rising edge the enable
  // settled in the low phase before it, and holds through the high phase
  always_comb begin
    if (started) begin
      a_low_with_clk : assert (clk || (domain_clk == '0));
      a_rise_takes_enable : assert (!(clk && !clk_held) || (domain_clk == enable_held));
      a_held_while_high : assert (!(clk && clk_held) || (domain_clk == domain_clk_held));
    end
  end

endmodule
