// APB4 testbench: wait state, errors, strobes and reset of the in-field access path
`timescale 1ns / 1ps
module tb_apb;
  import lnl_pkg::*;

  localparam time CLK_HALF = 1.5ns;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rst;
  int   errors = 0;
  int   cycle = 0;

  always #(CLK_HALF) clk = !clk;

  // APB requester signals
  logic                      psel = 1'b0;
  logic                      penable = 1'b0;
  logic                      pwrite = 1'b0;
  logic [LNL_APB_ADDR_W-1:0] paddr = '0;
  logic [LNL_REG_DATA_W-1:0] pwdata = '0;
  logic [               3:0] pstrb = '0;
  logic [               2:0] pprot = '0;
  logic [LNL_REG_DATA_W-1:0] prdata;
  logic                      pready;
  logic                      pslverr;

  lnl_reg_if bus ();
  lnl_profile_cfg_if prof_cfg ();
  lnl_cfg_t           cfg;
  lnl_status_t        status;
  lnl_stream_cfg_t    stream_cfg;
  lnl_reader_status_t reader_status;
  logic               start_allowed;
  logic               start_req;
  logic               abort_req;
  logic               clear_req;
  logic               fail_log_pop;
  logic               irq;

  lnl_reset_sync u_reset_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .rst  (rst)
  );

  lnl_apb_slave u_apb_slave (
      .clk    (clk),
      .rst    (rst),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .bus    (bus)
  );

  lnl_regfile #(
      .INFIELD(1'b1)
  ) u_regfile (
      .clk          (clk),
      .rst          (rst),
      .bus          (bus),
      .prof_cfg     (prof_cfg),
      .cfg          (cfg),
      .status       (status),
      .stream_cfg   (stream_cfg),
      .reader_status(reader_status),
      .start_pin    (1'b0),
      .start_allowed(start_allowed),
      .start_req    (start_req),
      .abort_req    (abort_req),
      .clear_req    (clear_req),
      .fail_log_pop (fail_log_pop),
      .irq          (irq)
  );

  // Profile tables stand-in with a committed active bank
  assign prof_cfg.accepted = 1'b1;
  assign prof_cfg.rdata = 32'h0;
  assign prof_cfg.shadow_state = LNL_SHADOW_EMPTY;
  assign prof_cfg.active_bank = 1'b0;
  assign prof_cfg.active_valid = 1'b1;
  assign prof_cfg.commit_error = 1'b0;
  assign prof_cfg.commit_reason = '0;
  assign status = '0;
  assign reader_status = '0;

  // Cycle n begins at edge n; edge 0 is the first edge that samples rst_n high
  logic rst_n_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle = 0;
      rst_n_seen = 1'b0;
    end else if (!rst_n_seen) begin
      rst_n_seen = 1'b1;
      cycle = 0;
    end else begin
      cycle++;
    end
  end

  // pready cycles and the start strobe, seen in the middle of each cycle. The
  // outputs are flops, so they are low in every cycle that begins at an edge
  // where the core is in reset, and they never change between edges.
  int ready_cycles[$];
  int start_cycles[$];
  logic rst_at_edge = 1'b1;
  logic [LNL_REG_DATA_W+1:0] outputs_after_edge;
  always @(posedge clk) begin
    rst_at_edge <= rst;
    #0.1;
    outputs_after_edge = {pready, pslverr, prdata};
  end
  always @(negedge clk) begin
    #0.1;
    if (pready === 1'b1) ready_cycles.push_back(cycle);
    if (start_req === 1'b1) start_cycles.push_back(cycle);
    if (rst_at_edge === 1'b1 && (pready !== 1'b0 || pslverr !== 1'b0)) begin
      $display("ERROR pready or pslverr high in reset at cycle %0d", cycle);
      errors++;
    end
  end
  always @(negedge clk) begin
    #(CLK_HALF - 0.1ns);
    if (rst_n_seen && {pready, pslverr, prdata} !== outputs_after_edge) begin
      $display("ERROR APB outputs changed between edges in cycle %0d", cycle);
      errors++;
    end
  end

  task automatic check(input string what, input logic [63:0] got, input logic [63:0] want);
    if (got !== want) begin
      $display("ERROR %s: got 0x%0h, expected 0x%0h (cycle %0d)", what, got, want, cycle);
      errors++;
    end
  endtask

  // One transfer: setup, then access until pready. Checks that pready comes
  // exactly one cycle after the access phase begins, and returns the answer.
  task automatic transfer(input logic write, input logic [11:0] word, input logic [31:0] data,
                          input logic [3:0] strobe, output logic error, output logic [31:0] rdata);
    int access_cycle;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = {word, 2'($urandom)};
    pwdata  = data;
    pstrb   = write ? strobe : 4'h0;
    pprot   = 3'($urandom);
    @(negedge clk);
    check("pready in setup", pready, 1'b0);
    penable = 1'b1;
    access_cycle = cycle;
    #0.1;
    check("pready in the first access cycle", pready, 1'b0);
    @(negedge clk);
    check($sformatf("pready one cycle after access in %0d", access_cycle), pready, 1'b1);
    error = pslverr;
    rdata = prdata;
    if (error) check("prdata on error", prdata, 32'h0);
    @(posedge clk);
    #0.2;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'($urandom);
    paddr   = 14'($urandom);
    pwdata  = $urandom;
    @(negedge clk);
    check("pready after completion", pready, 1'b0);
  endtask

  task automatic write_expect(input logic [11:0] word, input logic [31:0] data,
                              input logic [3:0] strobe, input logic want_error);
    logic        error;
    logic [31:0] rdata;
    transfer(1'b1, word, data, strobe, error, rdata);
    check($sformatf("pslverr of write 0x%03h", word), error, want_error);
    check("write prdata", rdata, 32'h0);
  endtask

  task automatic read_expect(input logic [11:0] word, input logic [31:0] want,
                             input logic want_error);
    logic        error;
    logic [31:0] rdata;
    transfer(1'b0, word, '0, 4'h0, error, rdata);
    check($sformatf("pslverr of read 0x%03h", word), error, want_error);
    check($sformatf("read 0x%03h", word), rdata, want);
  endtask

  initial begin
    logic        error;
    logic [31:0] rdata;
    void'($urandom(11));

    // An access held through reset completes one cycle after the core leaves
    // reset (cycle 1), so pready is first high in cycle 2
    repeat (4) @(negedge clk);
    psel    = 1'b1;
    penable = 1'b1;
    pwrite  = 1'b0;
    paddr   = {LNL_REG_ID, 2'b00};
    repeat (4) @(negedge clk);
    check("pready in reset", pready, 1'b0);
    rst_n = 1'b1;
    wait (ready_cycles.size() == 1);
    check("first pready cycle", ready_cycles[0], 2);
    #0.2;
    check("first read data", prdata, 32'h4C4E_4C31);
    check("first read error", pslverr, 1'b0);
    @(posedge clk);
    #0.2;
    psel    = 1'b0;
    penable = 1'b0;

    // Reads, writes and back to back transfers
    read_expect(LNL_REG_ID, 32'h4C4E_4C31, 1'b0);
    read_expect(LNL_REG_VERSION, 32'h0001_0004, 1'b0);
    write_expect(LNL_REG_WATCHDOG, 32'h1234_5678, 4'hF, 1'b0);
    read_expect(LNL_REG_WATCHDOG, 32'h1234_5678, 1'b0);
    for (int n = 0; n < 50; n++) begin
      logic [31:0] value;
      value = $urandom;
      write_expect(LNL_REG_GOLDEN_FINAL_LO, value, 4'hF, 1'b0);
      read_expect(LNL_REG_GOLDEN_FINAL_LO, value, 1'b0);
    end

    // CHAIN_POLARITY words at their byte offsets, and a partial write refused
    for (int i = 0; i < 8; i++) begin
      write_expect(LNL_REG_CHAIN_POLARITY + 12'(i), 32'h0101_0101 << i, 4'hF, 1'b0);
    end
    for (int i = 0; i < 8; i++) begin
      read_expect(LNL_REG_CHAIN_POLARITY + 12'(i), 32'h0101_0101 << i, 1'b0);
    end
    write_expect(LNL_REG_CHAIN_POLARITY + 3, 32'hFFFF_FFFF, 4'h7, 1'b1);
    read_expect(LNL_REG_CHAIN_POLARITY + 3, 32'h0808_0808, 1'b0);

    // Test-point registers at their byte offsets
    for (int i = 0; i < 8; i++) begin
      write_expect(LNL_REG_TP_TABLE + 12'(i), 32'h0001_0003 << i, 4'hF, 1'b0);
    end
    for (int i = 0; i < 8; i++) begin
      read_expect(LNL_REG_TP_TABLE + 12'(i), 32'h0001_0003 << i, 1'b0);
    end
    read_expect(LNL_REG_TP_CTRL, 32'h1, 1'b0);
    write_expect(LNL_REG_TP_CTRL, 32'h0000_0019, 4'hF, 1'b0);
    read_expect(LNL_REG_TP_CTRL, 32'h8, 1'b0);
    write_expect(LNL_REG_TP_CTRL, 32'h0000_0002, 4'h1, 1'b1);
    read_expect(LNL_REG_TP_CTRL, 32'h8, 1'b0);
    read_expect(LNL_REG_TP_STATUS, 32'h0, 1'b0);
    write_expect(LNL_REG_TP_STATUS, 32'h1, 4'hF, 1'b1);

    // Errors: unmapped, read-only, refused, partial strobes
    read_expect(12'h003, 32'h0, 1'b1);
    write_expect(12'h003, 32'h1, 4'hF, 1'b1);
    write_expect(LNL_REG_ID, 32'h0, 4'hF, 1'b1);
    write_expect(LNL_REG_VERSION, 32'h0002_0001, 4'hF, 1'b1);
    read_expect(LNL_REG_VERSION, 32'h0001_0004, 1'b0);
    // This build has no TAP, but both builds take IDCODE from one package constant
    check("IDCODE of release 1.4", LNL_IDCODE, 32'h1A4E_1C01);

    // LBIST hold rate in bits 29:28, with bits 23 and 30 unused
    read_expect(LNL_REG_LBIST, 32'h0, 1'b0);
    write_expect(LNL_REG_LBIST, 32'hFFFF_FFFF, 4'hF, 1'b0);
    read_expect(LNL_REG_LBIST, 32'hBF7F_FFFF, 1'b0);
    check("cfg lbist hold of all ones", cfg.lbist_hold, 3);
    for (int k = 0; k < 4; k++) begin
      write_expect(LNL_REG_LBIST, 32'h4580_0010 | (k << 28), 4'hF, 1'b0);
      read_expect(LNL_REG_LBIST, 32'h0500_0010 | (k << 28), 1'b0);
      check($sformatf("cfg lbist hold %0d", k), cfg.lbist_hold, k);
    end
    write_expect(LNL_REG_LBIST, 32'h0000_0010, 4'h7, 1'b1);
    read_expect(LNL_REG_LBIST, 32'h3500_0010, 1'b0);
    write_expect(LNL_REG_LBIST, 32'h0000_0000, 4'hF, 1'b0);
    write_expect(LNL_REG_SE_TIMING, 32'h0000_0403, 4'hF, 1'b1);
    read_expect(LNL_REG_SE_TIMING, 32'h0000_0404, 1'b0);
    write_expect(LNL_REG_SE_TIMING, 32'h0005_0808, 4'hF, 1'b1);
    read_expect(LNL_REG_SE_TIMING, 32'h0000_0404, 1'b0);
    write_expect(LNL_REG_SE_TIMING, 32'h0004_0808, 4'hF, 1'b0);
    read_expect(LNL_REG_SE_TIMING, 32'h0004_0808, 1'b0);
    write_expect(LNL_REG_SE_TIMING, 32'h0000_0404, 4'hF, 1'b0);
    for (int strobe = 0; strobe < 15; strobe++) begin
      write_expect(LNL_REG_WATCHDOG, 32'hDEAD_0000 | strobe, 4'(strobe), 1'b1);
    end
    read_expect(LNL_REG_WATCHDOG, 32'h1234_5678, 1'b0);
    write_expect(LNL_REG_IRQ_ENABLE, 32'h1F, 4'h3, 1'b1);
    read_expect(LNL_REG_IRQ_ENABLE, 32'h0, 1'b0);
    write_expect(LNL_REG_PROF_CELL, 32'h0000_0001, 4'h7, 1'b1);
    write_expect(LNL_REG_PROFILE_CTRL, 32'h1, 4'hE, 1'b1);
    write_expect(LNL_REG_SE_TIMING, 32'h0000_0808, 4'h1, 1'b1);
    read_expect(LNL_REG_SE_TIMING, 32'h0000_0404, 1'b0);

    // The top word is an ordinary unmapped address
    read_expect(12'hFFF, 32'h0, 1'b1);
    write_expect(12'hFFF, 32'h0, 4'hF, 1'b1);

    // CTRL.start acts in its PREADY cycle, so S is the cycle after
    start_cycles.delete();
    ready_cycles.delete();
    write_expect(LNL_REG_CTRL, 32'h1, 4'h7, 1'b1);
    check("start with partial strobes", start_cycles.size(), 0);
    ready_cycles.delete();
    write_expect(LNL_REG_CTRL, 32'h1, 4'hF, 1'b0);
    #0.2;
    check("start strobes", start_cycles.size(), 1);
    check("start in the PREADY cycle", start_cycles[0], ready_cycles[0]);

    // Reset in the wait state: the write is lost and pready never rises
    write_expect(LNL_REG_WATCHDOG, 32'h0000_0042, 4'hF, 1'b0);
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = {LNL_REG_WATCHDOG, 2'b00};
    pwdata = 32'hCAFE_F00D;
    pstrb  = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    ready_cycles.delete();
    #0.2;
    rst_n = 1'b0;
    @(posedge clk);
    #0.2;
    check("pready after reset in the wait state", pready, 1'b0);
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    check("no pready for the lost transfer", ready_cycles.size(), 0);
    read_expect(LNL_REG_WATCHDOG, 32'h0, 1'b0);

    // Reset right after the edge that raises pready: the write was performed
    // at that edge, and pready and pslverr stay for the rest of their cycle
    // and fall at the next edge, which sees the reset
    write_expect(LNL_REG_WATCHDOG, 32'h0000_0042, 4'hF, 1'b0);
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = {LNL_REG_ID, 2'b00};
    pwdata = 32'hCAFE_F00D;
    pstrb  = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    ready_cycles.delete();
    @(posedge clk);
    #0.2;
    rst_n = 1'b0;
    #0.1;
    check("pready of a transfer completing as reset arrives", pready, 1'b1);
    check("pslverr of a transfer completing as reset arrives", pslverr, 1'b1);
    @(negedge clk);
    check("pready to the end of its cycle", pready, 1'b1);
    psel    = 1'b0;
    penable = 1'b0;
    @(posedge clk);
    #0.2;
    check("pready at the edge that sees reset", pready, 1'b0);
    check("pslverr at the edge that sees reset", pslverr, 1'b0);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    check("one pready for the completed transfer", ready_cycles.size(), 1);
    read_expect(LNL_REG_WATCHDOG, 32'h0, 1'b0);

    // A setup phase in cycle 1, the first cycle out of reset
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (rst_n_seen);
    @(negedge clk);
    @(negedge clk);
    check("setup cycle", cycle, 1);
    ready_cycles.delete();
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = {LNL_REG_STREAM_BURST, 2'b00};
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    check("pready of the first transfer after reset", pready, 1'b1);
    check("data of the first transfer after reset", prdata, 32'h0000_0410);
    #0.2;
    check("pready cycle of the first transfer", ready_cycles[0], 3);
    @(posedge clk);
    #0.2;
    psel    = 1'b0;
    penable = 1'b0;

    repeat (4) @(negedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #1ms;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
