// Top-level testbench of the tester build.
`timescale 1ns / 1ps

module lnl_tb_top;

  import lnl_tb_pkg::*;
  import lnl_tb_test_pkg::*;

  localparam realtime TCK_HALF_PERIOD = 5ns;

  lnl_tb_if pins ();

  logic [CHAINS-1:0] scan_out;

  initial begin
    pins.tck = 1'b0;
    pins.rst_n = 1'b1;
    flush_checks = 1'b1;
  end

  // tck can be held low longer, so that a timed request meets its clk cycle
  always begin
    #(TCK_HALF_PERIOD);
    if (tck_low_until > $realtime) #(tck_low_until - $realtime);
    pins.tck = 1'b1;
    #(TCK_HALF_PERIOD);
    pins.tck = 1'b0;
  end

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
      .domain_clk(pins.domain_clk),
      .tp_enable(pins.tp_enable)
  );

  lnl_tb_bench u_bench (
      .clk(pins.clk),
      .rst_n(pins.rst_n),
      .cycle(pins.cycle),
      .scan_in(pins.scan_in),
      .scan_out(scan_out),
      .scan_enable(pins.scan_enable),
      .domain_clk(pins.domain_clk),
      .tp_enable(pins.tp_enable)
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

  // Reset values of every output, from a core reset until the next session starts
  always @(posedge pins.clk) begin
    #(0.5ns);
    if (reset_quiet && start_cycle >= 0 && pins.cycle > start_cycle) reset_quiet = 1'b0;
    if (reset_quiet) begin
      check_count++;
      if (pins.scan_enable !== 1'b0 || pins.scan_in !== '0 || pins.chan_out !== '0 ||
          pins.domain_clk !== '1 || pins.tp_enable !== '0) begin
        fail($sformatf(
             "cycle %0d after a core reset: scan_enable %b, scan_in %0s, chan_out %h, domain_clk %b, tp_enable %h",
             pins.cycle,
             pins.scan_enable,
             pins.scan_in === '0 ? "zero" : "not zero",
             pins.chan_out,
             pins.domain_clk,
             pins.tp_enable
             ));
      end
    end
  end

  initial begin
    string case_dir;
    string next_dir;
    string third_dir;
    string scenario;
    int event_offset;
    real lead;
    lnl_tb_case the_case;
    lnl_tb_case next_case;
    lnl_tb_test test;
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "TEST FAILED: no +case=DIR given");
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "normal";
    if (!$value$plusargs("event_offset=%d", event_offset)) event_offset = -1;
    void'($value$plusargs("printed_errors=%d", printed_errors));
    if ($value$plusargs("update_lead=%f", lead)) update_lead = lead * 1ns;
    if ($value$plusargs("fault_pattern=%d", fault_pattern)) begin
      void'($value$plusargs("fault_chain=%d", fault_chain));
      void'($value$plusargs("fault_shift=%d", fault_shift));
      void'($value$plusargs("fault_logged=%d", fault_logged));
    end
    the_case = new(case_dir);
    the_case.read();
    the_case.write_whole_config();
    next_case = null;
    if ($value$plusargs("next_case=%s", next_dir)) begin
      next_case = new(next_dir);
      next_case.read();
      next_case.write_whole_config();
    end
    test = new(pins, the_case, next_case);
    if ($value$plusargs("third_case=%s", third_dir)) begin
      test.third_case = new(third_dir);
      test.third_case.read();
      test.third_case.write_whole_config();
    end
    test.run(scenario, event_offset);

    $display("%0d checks, %0d errors, %0d register accesses", check_count, error_count,
             test.jtag.accesses);
    if (error_count == 0 && check_count > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors in %0d checks", error_count, check_count);
    $finish;
  end

endmodule
