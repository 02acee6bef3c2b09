// Top-level testbench of the in-field build.
`timescale 1ns / 1ps

module lnl_tb_infield_top;

  import lnl_tb_pkg::*;
  import lnl_tb_infield_pkg::*;
  import lnl_tb_infield_test_pkg::*;

  localparam int unsigned ADDR_W = 40;
  localparam int unsigned DATA_W = 64;
  localparam int unsigned ID_W = 4;
  localparam int unsigned LEN_W = 8;

  lnl_tb_infield_if pins ();

  logic [CHAINS-1:0] scan_out;
  logic [ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arready;
  logic [ID_W-1:0] rid;
  logic [DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;

  initial begin
    pins.rst_n = 1'b1;
    pins.cycle = -1;
  end

  // Edge n is the n-th rising edge with rst_n sampled high; cycle n follows it
  always @(posedge pins.clk) begin
    if (!pins.rst_n) pins.cycle <= -1;
    else pins.cycle <= pins.cycle + 1;
  end

  lnl_top_infield u_dut (
      .clk(pins.clk),
      .rst_n(pins.rst_n),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(arsize),
      .arburst(arburst),
      .arcache(arcache),
      .arprot(arprot),
      .arvalid(pins.arvalid),
      .arready(arready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .rvalid(rvalid),
      .rready(pins.rready),
      .psel(pins.psel),
      .penable(pins.penable),
      .pwrite(pins.pwrite),
      .paddr(pins.paddr),
      .pwdata(pins.pwdata),
      .pstrb(pins.pstrb),
      .pprot(pins.pprot),
      .prdata(pins.prdata),
      .pready(pins.pready),
      .pslverr(pins.pslverr),
      .irq(pins.irq),
      .sm_start(pins.sm_start),
      .sm_busy(pins.sm_busy),
      .sm_done(pins.sm_done),
      .sm_pass(pins.sm_pass),
      .sm_fail(pins.sm_fail),
      .sm_error(pins.sm_error),
      .sm_cycles(pins.sm_cycles),
      .scan_in(pins.scan_in),
      .scan_out(scan_out),
      .scan_enable(pins.scan_enable),
      .domain_clk(pins.domain_clk),
      .tp_enable(pins.tp_enable)
  );

  lnl_tb_axi_memory #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .ID_W  (ID_W),
      .LEN_W (LEN_W)
  ) u_memory (
      .clk(pins.clk),
      .rst_n(pins.rst_n),
      .cycle(pins.cycle),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(arsize),
      .arburst(arburst),
      .arcache(arcache),
      .arprot(arprot),
      .arvalid(pins.arvalid),
      .arready(arready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .rvalid(rvalid),
      .rready(pins.rready)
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

  lnl_tb_safety_manager u_safety_manager (
      .clk(pins.clk),
      .cycle(pins.cycle),
      .sm_start(pins.sm_start),
      .sm_busy(pins.sm_busy),
      .sm_done(pins.sm_done),
      .sm_pass(pins.sm_pass),
      .sm_fail(pins.sm_fail),
      .sm_error(pins.sm_error),
      .sm_cycles(pins.sm_cycles),
      .irq(pins.irq),
      .arvalid(pins.arvalid)
  );

  // The APB and AXI outputs come from flops, so they change at a rising clk edge only
  realtime clk_edge_time = 0;
  int flop_output_changes = 0;
  always @(posedge pins.clk) clk_edge_time = $realtime;

  function automatic void check_output_change(string bus);
    if (!flop_output_checks || pins.rst_n !== 1'b1 || pins.cycle < 1) return;
    check_count++;
    flop_output_changes++;
    if ($realtime != clk_edge_time) begin
      fail($sformatf(
           "cycle %0d: %s outputs changed %0.1f ns after the clk edge",
           pins.cycle,
           bus,
           ($realtime - clk_edge_time) / 1ns
           ));
    end
  endfunction

  always @(pins.pready or pins.pslverr or pins.prdata) check_output_change("APB");

  always @(arid or araddr or arlen or arsize or arburst or arcache or arprot or pins.arvalid or
           pins.rready) begin
    check_output_change("AXI");
  end

  initial begin
    string case_dir;
    string second_dir;
    string third_dir;
    string scenario;
    int event_offset;
    lnl_tb_infield_case first;
    lnl_tb_infield_case second;
    lnl_tb_infield_test test;
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "TEST FAILED: no +case=DIR given");
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "session";
    if (!$value$plusargs("event_offset=%d", event_offset)) event_offset = -1;
    first = new(case_dir);
    first.read();
    if ($value$plusargs("second_case=%s", second_dir)) begin
      second = new(second_dir);
      second.read();
    end else begin
      second = first;
    end
    test = new(pins, first, second);
    if ($value$plusargs("third_case=%s", third_dir)) begin
      test.third = new(third_dir);
      test.third.read();
    end
    test.run(scenario, event_offset);
    if (flop_output_checks) begin
      $display("%0d changes of the APB and AXI outputs checked", flop_output_changes);
      if (flop_output_changes == 0) fail("the APB and AXI outputs never changed under the checks");
    end

    $display("%0d checks, %0d errors, %0d APB transfers", check_count, error_count,
             test.apb.accesses);
    if (error_count == 0 && check_count > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors in %0d checks", error_count, check_count);
    $finish;
  end

endmodule
