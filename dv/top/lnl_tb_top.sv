// Top-level testbench of the tester build.
`timescale 1ns / 1ps

module lnl_tb_top;

  import lnl_tb_pkg::*;
  import lnl_tb_test_pkg::*;

  localparam realtime CLK_HALF_PERIOD = 1.5ns;
  localparam realtime TCK_HALF_PERIOD = 5ns;

  lnl_tb_if pins ();

  logic [CHAINS-1:0] scan_out;

  initial begin
    pins.clk   = 1'b0;
    pins.tck   = 1'b0;
    pins.rst_n = 1'b1;
  end

  always #(CLK_HALF_PERIOD) pins.clk = ~pins.clk;
  always #(TCK_HALF_PERIOD) pins.tck = ~pins.tck;

  lnl_top_tester u_dut (
      .clk(pins.clk),
      .rst_n(pins.rst_n),
      .tck(pins.tck),
      .tms(pins.tms),
      .tdi(pins.tdi),
      .tdo(pins.tdo),
      .trst_n(pins.trst_n),
      .chan_in(pins.chan_in),
      .chan_out(pins.chan_out),
      .scan_in(pins.scan_in),
      .scan_out(scan_out),
      .scan_enable(pins.scan_enable),
      .domain_clk(pins.domain_clk)
  );

  lnl_tb_partition #(
      .CHAINS(CHAINS),
      .ROWS(ROWS),
      .DOMAINS(DOMAINS)
  ) u_partition (
      .clk(pins.clk),
      .scan_in(pins.scan_in),
      .scan_out(scan_out),
      .scan_enable(pins.scan_enable),
      .domain_clk(pins.domain_clk)
  );

  lnl_tb_tester #(
      .CHANNELS(CHANNELS)
  ) u_tester (
      .clk(pins.clk),
      .rst_n(pins.rst_n),
      .chan_in(pins.chan_in),
      .chan_out(pins.chan_out),
      .cycle(pins.cycle)
  );

  lnl_tb_monitor #(
      .CHAINS (CHAINS),
      .DOMAINS(DOMAINS)
  ) u_monitor (
      .clk(pins.clk),
      .rst_n(pins.rst_n),
      .scan_enable(pins.scan_enable),
      .domain_clk(pins.domain_clk),
      .scan_in(pins.scan_in),
      .cycle(pins.cycle)
  );

  // Cycle watchdog
  initial begin
    int max_cycles;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    forever begin
      @(posedge pins.clk);
      if (pins.cycle > max_cycles) begin
        $display("TEST FAILED: watchdog, cycle %0d passed the limit of %0d", pins.cycle,
                 max_cycles);
        $finish;
      end
    end
  end

  initial begin
    string case_dir;
    string scenario;
    int event_offset;
    lnl_tb_case the_case;
    lnl_tb_test test;
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "TEST FAILED: no +case=DIR given");
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "normal";
    if (!$value$plusargs("event_offset=%d", event_offset)) event_offset = -1;
    if ($value$plusargs("fault_pattern=%d", fault_pattern)) begin
      void'($value$plusargs("fault_chain=%d", fault_chain));
      void'($value$plusargs("fault_shift=%d", fault_shift));
      void'($value$plusargs("fault_logged=%d", fault_logged));
    end
    the_case = new(case_dir);
    the_case.read();
    test = new(pins, the_case);
    test.run(scenario, event_offset);

    $display("%0d checks, %0d errors, %0d register accesses", check_count, error_count,
             test.jtag.accesses);
    if (error_count == 0 && check_count > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors in %0d checks", error_count, check_count);
    $finish;
  end

endmodule
