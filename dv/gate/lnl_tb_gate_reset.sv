`timescale 1ns / 1ps

// Reset from unknown state and IDCODE on the synthesized tester netlist
module lnl_tb_gate_reset;

  localparam int unsigned CHANNELS = 16;
  localparam int unsigned OUTPUTS = 16;
  localparam int unsigned CHAINS = 256;
  localparam int unsigned DOMAINS = 4;
  localparam int unsigned GROUPS = 16;

  localparam realtime CLK_HALF = 1.5ns;
  localparam realtime TCK_HALF = 5ns;
  localparam realtime SETTLE = 0.2ns;

  localparam int unsigned RESET_CYCLES = 12;
  localparam int unsigned SETTLE_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 64;
  localparam logic [3:0] IR_IDCODE = 4'b0001;
  localparam logic [31:0] IDCODE = 32'h1A4E1C01;
  localparam int unsigned ERROR_LIMIT = 10;

  logic clk = 1'b0;
  logic rst_n;
  logic tck = 1'b0;
  logic tms;
  logic tdi;
  logic trst_n;
  logic tdo;
  logic [CHANNELS-1:0] chan_in;
  logic [OUTPUTS-1:0] chan_out;
  logic [CHAINS-1:0] scan_in;
  logic [CHAINS-1:0] scan_out;
  logic scan_enable;
  logic [DOMAINS-1:0] domain_clk;
  logic [GROUPS-1:0] tp_enable;

  bit core_done = 1'b0;
  int unsigned errors = 0;
  string first_error = "";

  lnl_top_tester u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .tck        (tck),
      .tms        (tms),
      .tdi        (tdi),
      .tdo        (tdo),
      .trst_n     (trst_n),
      .chan_in    (chan_in),
      .chan_out   (chan_out),
      .scan_in    (scan_in),
      .scan_out   (scan_out),
      .scan_enable(scan_enable),
      .domain_clk (domain_clk),
      .tp_enable  (tp_enable)
  );

  always #(CLK_HALF) clk = !clk;
  always #(TCK_HALF) tck = !tck;

  function automatic void fail(string message);
    if (errors == 0) first_error = message;
    if (errors < ERROR_LIMIT) $display("%0t ERROR: %s", $realtime, message);
    errors++;
  endfunction

  // Control outputs
  function automatic void check_known(string phase);
    if ($isunknown(scan_enable)) fail($sformatf("%s: scan_enable is %b", phase, scan_enable));
    if ($isunknown(scan_in)) fail($sformatf("%s: scan_in is %h", phase, scan_in));
    if ($isunknown(chan_out)) fail($sformatf("%s: chan_out is %h", phase, chan_out));
    if ($isunknown(domain_clk)) fail($sformatf("%s: domain_clk is %b", phase, domain_clk));
    if ($isunknown(tp_enable)) fail($sformatf("%s: tp_enable is %h", phase, tp_enable));
  endfunction

  function automatic void check_idle(string phase);
    check_known(phase);
    if (scan_enable !== 1'b0) fail($sformatf("%s: scan_enable is %b", phase, scan_enable));
    if (tp_enable !== '0) fail($sformatf("%s: tp_enable is %h", phase, tp_enable));
    if (domain_clk !== {DOMAINS{clk}}) begin
      fail($sformatf("%s: domain_clk is %b with clk %b", phase, domain_clk, clk));
    end
  endfunction

  function automatic void check_in_reset();
    check_idle("in reset");
    if (scan_in !== '0) fail($sformatf("in reset: scan_in is %h", scan_in));
    if (chan_out !== '0) fail($sformatf("in reset: chan_out is %h", chan_out));
  endfunction

  // Both clk phases of each cycle
  task automatic watch_cycles(int unsigned cycles, bit in_reset);
    repeat (cycles) begin
      @(posedge clk);
      #(SETTLE);
      if (in_reset) check_in_reset();
      else check_idle("after reset");
      @(negedge clk);
      #(SETTLE);
      if (in_reset) check_in_reset();
      else check_idle("after reset");
    end
  endtask

  // One tck cycle: drive on the falling edge, sample tdo on the rising edge
  task automatic jtag_step(input logic tms_value, input logic tdi_value, output logic tdo_value);
    @(negedge tck);
    tms = tms_value;
    tdi = tdi_value;
    @(posedge tck);
    tdo_value = tdo;
    if ($isunknown(tdo)) fail($sformatf("tdo is %b", tdo));
  endtask

  // From Run-Test/Idle or Test-Logic-Reset back to Run-Test/Idle, bit 0 first
  task automatic jtag_shift(input bit is_instruction, input int unsigned width,
                            input logic [31:0] data_in, output logic [31:0] data_out);
    logic seen;
    data_out = '0;
    jtag_step(1'b0, 1'b0, seen);
    jtag_step(1'b1, 1'b0, seen);
    if (is_instruction) jtag_step(1'b1, 1'b0, seen);
    jtag_step(1'b0, 1'b0, seen);
    jtag_step(1'b0, 1'b0, seen);
    for (int unsigned n = 0; n < width; n++) begin
      jtag_step(n == width - 1, data_in[n], seen);
      data_out[n] = seen;
    end
    jtag_step(1'b1, 1'b0, seen);
    jtag_step(1'b0, 1'b0, seen);
  endtask

  task automatic check_idcode(string when);
    logic [31:0] value;
    jtag_shift(1'b0, 32, '0, value);
    if (value !== IDCODE) fail($sformatf("IDCODE %s is %h", when, value));
  endtask

  // Core side
  initial begin
    rst_n = 1'b0;
    chan_in = 'x;
    scan_out = 'x;

    repeat (2) @(posedge clk);
    watch_cycles(RESET_CYCLES, 1'b1);

    @(negedge clk);
    rst_n = 1'b1;
    chan_in = '0;
    scan_out = '0;
    watch_cycles(SETTLE_CYCLES, 1'b1);
    watch_cycles(IDLE_CYCLES, 1'b0);
    core_done = 1'b1;
    forever watch_cycles(1, 1'b0);
  end

  // TAP side, then the verdict
  initial begin
    logic [31:0] captured;

    trst_n = 1'b0;
    tms = 1'b1;
    tdi = 1'b0;
    repeat (3) @(negedge tck);
    trst_n = 1'b1;
    if ($isunknown(tdo)) fail($sformatf("tdo after TAP reset is %b", tdo));

    check_idcode("after TAP reset");
    jtag_shift(1'b1, 4, 32'(IR_IDCODE), captured);
    if (captured[3:0] !== 4'b0001) fail($sformatf("IR capture is %b", captured[3:0]));
    check_idcode("after IR scan");

    wait (core_done);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors, first: %s", errors, first_error);
    $finish;
  end

endmodule
