// Core clock, partition, monitor and cycle watchdog shared by the testbench tops.
module lnl_tb_bench
  import lnl_tb_pkg::*;
#(
    parameter realtime CLK_HALF_PERIOD = 1.5ns
) (
    output logic                 clk,
    input  logic                 rst_n,
    input  int                   cycle,
    input  logic [   CHAINS-1:0] scan_in,
    output logic [   CHAINS-1:0] scan_out,
    input  logic                 scan_enable,
    input  logic [  DOMAINS-1:0] domain_clk,
    input  logic [TP_GROUPS-1:0] tp_enable
);

  initial clk = 1'b0;

  always #(CLK_HALF_PERIOD) clk = ~clk;

  logic scan_enable_flops;

  lnl_tb_partition #(
      .CHAINS(CHAINS),
      .ROWS(ROWS),
      .DOMAINS(DOMAINS)
  ) u_partition (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .scan_in(scan_in),
      .scan_out(scan_out),
      .scan_enable(scan_enable),
      .scan_enable_flops(scan_enable_flops),
      .domain_clk(domain_clk),
      .tp_enable(tp_enable)
  );

  lnl_tb_monitor #(
      .CHAINS(CHAINS),
      .DOMAINS(DOMAINS),
      .TP_GROUPS(TP_GROUPS)
  ) u_monitor (
      .clk(clk),
      .rst_n(rst_n),
      .scan_enable(scan_enable),
      .scan_enable_flops(scan_enable_flops),
      .domain_clk(domain_clk),
      .scan_in(scan_in),
      .tp_enable(tp_enable),
      .cycle(cycle)
  );

  // Cycle watchdog
  initial begin
    int max_cycles;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    forever begin
      @(posedge clk);
      if (cycle > max_cycles) begin
        $display("TEST FAILED: watchdog, cycle %0d passed the limit of %0d", cycle, max_cycles);
        $finish;
      end
    end
  end

endmodule
