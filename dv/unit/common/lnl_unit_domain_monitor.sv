// Domain clock monitor: every pulse must rise on a clk edge and last a full
// high phase. It records the cycle of each rise for the testbench to compare.
module lnl_unit_domain_monitor
  import lnl_pkg::*;
#(
    parameter realtime     PERIOD     = 10.0,
    parameter int unsigned MAX_CYCLES = 20000
) (
    input logic [LNL_DOMAINS-1:0] domain_clk
);

  localparam realtime HALF = PERIOD / 2;

  logic [LNL_DOMAINS-1:0] observed[MAX_CYCLES];

  initial begin
    for (int n = 0; n < MAX_CYCLES; n++) observed[n] = '0;
  end

  // Cycle n runs from the rising clk edge at HALF + n * PERIOD
  function automatic int unsigned cycle_at(realtime t);
    return $rtoi((t - HALF) / PERIOD + 0.001);
  endfunction

  for (genvar d = 0; d < LNL_DOMAINS; d++) begin : g_domain
    realtime rise_time = -1.0;

    always @(posedge domain_clk[d]) begin
      rise_time = $realtime;
      if ((rise_time - HALF) - PERIOD * real'(cycle_at(rise_time)) != 0.0) begin
        lnl_unit_pkg::fail($sformatf(
                           "domain %0d rose off a clk edge (cycle %0d)", d, cycle_at(rise_time)));
      end
      observed[cycle_at(rise_time)][d] = 1'b1;
    end

    always @(negedge domain_clk[d]) begin
      if (rise_time >= 0.0 && $realtime - rise_time != HALF) begin
        lnl_unit_pkg::fail($sformatf(
                           "domain %0d pulse of %0t, not a full high phase (cycle %0d)",
                           d,
                           $realtime - rise_time,
                           cycle_at(
                               $realtime
                           )
                           ));
      end
    end
  end

endmodule
