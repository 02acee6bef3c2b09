`timescale 1ns / 1ps

// Reset from unknown state and register reads on the synthesized in-field netlist
module lnl_tb_gate_reset_infield;

  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned APB_ADDR_W = 14;
  localparam int unsigned DATA_W = 32;
  localparam int unsigned CHAINS = 256;
  localparam int unsigned DOMAINS = 4;
  localparam int unsigned GROUPS = 16;

  localparam realtime CLK_HALF = 1.5ns;
  localparam realtime SETTLE = 0.2ns;

  localparam int unsigned RESET_CYCLES = 12;
  localparam int unsigned SETTLE_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;
  localparam int unsigned READY_LIMIT = 8;
  localparam int unsigned ERROR_LIMIT = 10;

  // Registers and their reset values
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_STATUS = 12'h002;
  localparam logic [11:0] REG_SE_TIMING = 12'h009;
  localparam logic [11:0] REG_WATCHDOG = 12'h00A;
  localparam logic [11:0] REG_STREAM_BURST = 12'h053;
  localparam logic [11:0] REG_STREAM_TIMING = 12'h054;
  localparam logic [11:0] REG_STREAM_DRAIN = 12'h055;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h05C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h05D;
  localparam logic [11:0] REG_UNMAPPED = 12'h0FF;
  localparam logic [31:0] ID_VALUE = 32'h4C4E4C31;
  localparam logic [31:0] WATCHDOG_VALUE = 32'h00C0FFEE;

  logic clk = 1'b0;
  logic rst_n;

  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  logic sm_start;
  logic sm_busy;
  logic sm_done;
  logic sm_pass;
  logic sm_fail;
  logic [3:0] sm_error;
  logic [63:0] sm_cycles;

  logic [CHAINS-1:0] scan_in;
  logic [CHAINS-1:0] scan_out;
  logic scan_enable;
  logic [DOMAINS-1:0] domain_clk;
  logic [GROUPS-1:0] tp_enable;

  bit in_reset = 1'b1;
  bit bus_busy = 1'b0;
  int unsigned errors = 0;
  string first_error = "";

  lnl_top_infield u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .arid       (arid),
      .araddr     (araddr),
      .arlen      (arlen),
      .arsize     (arsize),
      .arburst    (arburst),
      .arcache    (arcache),
      .arprot     (arprot),
      .arvalid    (arvalid),
      .arready    (arready),
      .rid        (rid),
      .rdata      (rdata),
      .rresp      (rresp),
      .rlast      (rlast),
      .rvalid     (rvalid),
      .rready     (rready),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .irq        (irq),
      .sm_start   (sm_start),
      .sm_busy    (sm_busy),
      .sm_done    (sm_done),
      .sm_pass    (sm_pass),
      .sm_fail    (sm_fail),
      .sm_error   (sm_error),
      .sm_cycles  (sm_cycles),
      .scan_in    (scan_in),
      .scan_out   (scan_out),
      .scan_enable(scan_enable),
      .domain_clk (domain_clk),
      .tp_enable  (tp_enable)
  );

  always #(CLK_HALF) clk = !clk;

  function automatic void fail(string message);
    if (errors == 0) first_error = message;
    if (errors < ERROR_LIMIT) $display("%0t ERROR: %s", $realtime, message);
    errors++;
  endfunction

  function automatic void expect_known(string phase, string name, logic [255:0] value, int width);
    for (int n = 0; n < width; n++) begin
      if ($isunknown(value[n])) begin
        fail($sformatf("%s: %s bit %0d is %b", phase, name, n, value[n]));
        return;
      end
    end
  endfunction

  // Every output
  function automatic void check_known(string phase);
    expect_known(phase, "arid", 256'(arid), AXI_ID_W);
    expect_known(phase, "araddr", 256'(araddr), AXI_ADDR_W);
    expect_known(phase, "arlen", 256'(arlen), AXI_LEN_W);
    expect_known(phase, "arsize", 256'(arsize), 3);
    expect_known(phase, "arburst", 256'(arburst), 2);
    expect_known(phase, "arcache", 256'(arcache), 4);
    expect_known(phase, "arprot", 256'(arprot), 3);
    expect_known(phase, "arvalid", 256'(arvalid), 1);
    expect_known(phase, "rready", 256'(rready), 1);
    expect_known(phase, "prdata", 256'(prdata), DATA_W);
    expect_known(phase, "pready", 256'(pready), 1);
    expect_known(phase, "pslverr", 256'(pslverr), 1);
    expect_known(phase, "irq", 256'(irq), 1);
    expect_known(phase, "sm_busy", 256'(sm_busy), 1);
    expect_known(phase, "sm_done", 256'(sm_done), 1);
    expect_known(phase, "sm_pass", 256'(sm_pass), 1);
    expect_known(phase, "sm_fail", 256'(sm_fail), 1);
    expect_known(phase, "sm_error", 256'(sm_error), 4);
    expect_known(phase, "sm_cycles", 256'(sm_cycles), 64);
    expect_known(phase, "scan_in", scan_in, CHAINS);
    expect_known(phase, "scan_enable", 256'(scan_enable), 1);
    expect_known(phase, "domain_clk", 256'(domain_clk), DOMAINS);
    expect_known(phase, "tp_enable", 256'(tp_enable), GROUPS);
  endfunction

  // No session runs, so nothing is requested and the partition is idle
  function automatic void check_idle(string phase);
    check_known(phase);
    if (scan_enable !== 1'b0) fail($sformatf("%s: scan_enable is %b", phase, scan_enable));
    if (tp_enable !== '0) fail($sformatf("%s: tp_enable is %h", phase, tp_enable));
    if (domain_clk !== {DOMAINS{clk}}) begin
      fail($sformatf("%s: domain_clk is %b with clk %b", phase, domain_clk, clk));
    end
    if (arvalid !== 1'b0) fail($sformatf("%s: arvalid is %b", phase, arvalid));
    if (irq !== 1'b0) fail($sformatf("%s: irq is %b", phase, irq));
    if ({sm_busy, sm_done, sm_pass, sm_fail} !== 4'b0000) begin
      fail($sformatf(
           "%s: sm_busy, done, pass, fail are %b", phase, {sm_busy, sm_done, sm_pass, sm_fail}));
    end
    if (!bus_busy && pready !== 1'b0)
      fail($sformatf("%s: pready is %b with no transfer", phase, pready));
  endfunction

  function automatic void check_in_reset();
    check_idle("in reset");
    if (scan_in !== '0) fail("in reset: scan_in is not zero");
    if (pready !== 1'b0) fail($sformatf("in reset: pready is %b", pready));
  endfunction

  // Both clk phases of each cycle
  task automatic watch_cycles(int unsigned cycles);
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

  // One APB4 transfer: setup phase, then pready high in the second access cycle
  task automatic apb_transfer(input bit write, input logic [11:0] address, input logic [31:0] data,
                              output bit error, output logic [31:0] read_data);
    int unsigned waits;
    @(posedge clk);
    #(SETTLE);
    bus_busy = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = {address, 2'b00};
    pwdata = write ? data : '0;
    pstrb = write ? 4'hF : 4'h0;
    @(posedge clk);
    #(SETTLE);
    penable = 1'b1;
    waits   = 0;
    forever begin
      @(negedge clk);
      if ($isunknown(pready)) fail($sformatf("pready is %b in a transfer", pready));
      if (pready === 1'b1) break;
      waits++;
      if (waits == READY_LIMIT) begin
        fail($sformatf("no pready for address 0x%03h", address));
        break;
      end
    end
    if (waits != 1) fail($sformatf("address 0x%03h took %0d wait states", address, waits));
    error = pslverr;
    read_data = prdata;
    if ($isunknown(pslverr)) fail($sformatf("pslverr is %b at address 0x%03h", pslverr, address));
    if ($isunknown(prdata)) fail($sformatf("prdata is %h at address 0x%03h", prdata, address));
    @(posedge clk);
    #(SETTLE);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    bus_busy = 1'b0;
  endtask

  task automatic expect_read(input logic [11:0] address, input logic [31:0] expected);
    bit error;
    logic [31:0] value;
    apb_transfer(1'b0, address, '0, error, value);
    if (error) fail($sformatf("read of 0x%03h answered with an error", address));
    else if (value !== expected) begin
      fail($sformatf("read of 0x%03h is %h, expected %h", address, value, expected));
    end
  endtask

  task automatic expect_write(input logic [11:0] address, input logic [31:0] data);
    bit error;
    logic [31:0] value;
    apb_transfer(1'b1, address, data, error, value);
    if (error) fail($sformatf("write of 0x%03h answered with an error", address));
  endtask

  task automatic expect_refused_read(input logic [11:0] address);
    bit error;
    logic [31:0] value;
    apb_transfer(1'b0, address, '0, error, value);
    if (!error) fail($sformatf("read of unmapped 0x%03h was not refused", address));
    if (value !== '0) fail($sformatf("refused read of 0x%03h returned %h", address, value));
  endtask

  // Every input is unknown in reset, then quiet
  initial begin
    rst_n = 1'b0;
    {arready, rid, rdata, rresp, rlast, rvalid} = 'x;
    {psel, penable, pwrite, paddr, pwdata, pstrb, pprot} = 'x;
    sm_start = 1'bx;
    scan_out = 'x;

    repeat (2) @(posedge clk);
    watch_cycles(RESET_CYCLES);

    @(negedge clk);
    rst_n = 1'b1;
    {arready, rid, rdata, rresp, rlast, rvalid} = '0;
    {psel, penable, pwrite, paddr, pwdata, pstrb, pprot} = '0;
    sm_start = 1'b0;
    scan_out = '0;
    watch_cycles(SETTLE_CYCLES);
    in_reset = 1'b0;
    forever watch_cycles(1);
  end

  // Register reads after reset, then the verdict
  initial begin
    wait (!in_reset);
    repeat (IDLE_CYCLES) @(posedge clk);

    expect_read(REG_ID, ID_VALUE);
    expect_read(REG_STATUS, 32'h0);
    expect_read(REG_SE_TIMING, 32'h0000_0404);
    expect_read(REG_STREAM_BURST, 32'h0000_0410);
    expect_read(REG_STREAM_TIMING, 32'h0040_0010);
    expect_read(REG_STREAM_DRAIN, 32'h0000_0400);
    expect_read(REG_IRQ_ENABLE, 32'h0);
    expect_read(REG_IRQ_STATUS, 32'h0);
    expect_refused_read(REG_UNMAPPED);
    expect_write(REG_WATCHDOG, WATCHDOG_VALUE);
    expect_read(REG_WATCHDOG, WATCHDOG_VALUE);
    repeat (IDLE_CYCLES) @(posedge clk);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors, first: %s", errors, first_error);
    $finish;
  end

endmodule
