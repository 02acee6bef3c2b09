// Compactor, response checker and failure log together on compare unloads
module tb_response_path;
  import lnl_pkg::*;
  import lnl_unit_pkg::random_chains;

  logic                                     clk;
  logic                                     rst;
  logic            [        LNL_CHAINS-1:0] scan_out;
  logic            [       LNL_OUTPUTS-1:0] chan_out;
  logic                                     log_push;
  lnl_fail_entry_t                          log_entry;
  logic                                     response_fail;
  logic                                     pop;
  logic                                     valid;
  lnl_fail_entry_t                          head;
  logic            [LNL_FAIL_LOG_CNT_W-1:0] count;
  logic                                     overflow;
  logic            [                  15:0] dropped;

  int unsigned                              shifts;
  int unsigned                              entries_checked;
  int unsigned                              faults_injected;

  lnl_unload_if unload ();
  lnl_resp_if resp ();
  lnl_session_if session ();

  lnl_xmask_compactor u_compactor (
      .clk     (clk),
      .rst     (rst),
      .scan_out(scan_out),
      .unload  (unload),
      .resp    (resp),
      .chan_out(chan_out)
  );

  lnl_response_checker u_checker (
      .clk          (clk),
      .rst          (rst),
      .session      (session),
      .resp         (resp),
      .log_push     (log_push),
      .log_entry    (log_entry),
      .response_fail(response_fail)
  );

  lnl_fail_log u_log (
      .clk       (clk),
      .rst       (rst),
      .clear     (session.start),
      .push      (log_push),
      .push_entry(log_entry),
      .pop       (pop),
      .valid     (valid),
      .head      (head),
      .count     (count),
      .overflow  (overflow),
      .dropped   (dropped)
  );

  lnl_fail_entry_t expected_entries[$];

  lnl_unit_clock #(.PERIOD(2.0)) u_clock (.clk(clk));

  function automatic logic [15:0] model_compact(logic [255:0] chains);
    return lnl_unit_pkg::compact(chains, '0);
  endfunction

  task automatic report_error(string reason);
    lnl_unit_pkg::fail(reason);
  endtask

  // Pop and compare every logged entry
  always @(posedge clk) begin
    #0.3;
    pop = 1'b0;
    if (!rst && valid && !pop) begin
      if (expected_entries.size() == 0) begin
        report_error($sformatf("unexpected entry %h", head));
      end else begin
        if (head !== expected_entries[0]) begin
          report_error($sformatf("entry %h, expected %h", head, expected_entries[0]));
        end
        void'(expected_entries.pop_front());
        entries_checked++;
      end
      pop = 1'b1;
      @(posedge clk);
      #0.3;
      pop = 1'b0;
    end
  end

  // One compare unload shift of a good response with some chains flipped
  task automatic unload_shift(logic [255:0] good, logic [255:0] flips, logic [255:0] mask,
                              logic [15:0] enable, logic [15:0] pattern, logic [9:0] slice);
    logic [15:0] expected;
    logic [15:0] mismatch;
    expected = model_compact(good & ~mask);
    mismatch = (model_compact((good ^ flips) & ~mask) ^ expected) & enable;
    if (mismatch != '0) begin
      expected_entries.push_back('{diagnose: 1'b0, pass: '0, pattern: pattern, slice: slice,
                                 mismatch: mismatch});
    end
    unload.sample      = 1'b1;
    unload.mask        = mask;
    unload.compare     = 1'b1;
    unload.expect_word = {enable, expected};
    unload.pattern     = pattern;
    unload.slice       = slice;
    scan_out           = good ^ flips;
    @(posedge clk);
    #0.2;
    unload.sample = 1'b0;
    scan_out      = random_chains();
    repeat (3) @(posedge clk);
    #0.2;
    shifts++;
  endtask

  logic [255:0] flips;
  int unsigned a;
  int unsigned b;

  initial begin
    shifts                 = 0;
    entries_checked        = 0;
    faults_injected        = 0;
    pop                    = 1'b0;
    rst                    = 1'b1;
    scan_out               = '0;
    unload.sample          = 1'b0;
    unload.mask            = '0;
    unload.compare         = 1'b0;
    unload.diagnose        = 1'b0;
    unload.pass            = '0;
    unload.expect_word     = '0;
    unload.pattern         = '0;
    unload.slice           = '0;
    unload.last_shift      = 1'b0;
    unload.lbist_end       = 1'b0;
    unload.final_shift     = 1'b0;
    session.phase          = '0;
    session.armed          = 1'b0;
    session.start          = 1'b0;
    session.running        = 1'b1;
    session.stop           = 1'b0;
    session.lbist_active   = 1'b0;
    session.lbist_patterns = '0;
    session.lbist_only     = 1'b0;
    session.ended          = 1'b0;
    session.lbist_geometry = '0;
    repeat (3) @(posedge clk);
    #0.2;
    rst = 1'b0;

    // Clean responses log nothing
    for (int n = 0; n < 200; n++) begin
      unload_shift(random_chains(), '0, random_chains(), 16'($urandom), 16'(n), 10'(n));
    end
    if (response_fail) report_error("response_fail without a mismatch");

    // One or two unmasked failing chains with every output compared always log
    for (int n = 0; n < 1500; n++) begin
      a = $urandom_range(0, 255);
      b = $urandom_range(0, 255);
      flips = (256'(1) << a) | ((n % 2 == 1) ? (256'(1) << b) : '0);
      if (model_compact(flips) == '0) report_error("model misses a one or two chain fault");
      unload_shift(random_chains(), flips, random_chains() & ~flips, 16'hFFFF, 16'(n),
                   10'($urandom));
      faults_injected++;
    end
    if (!response_fail) report_error("response_fail not set");

    // Failing chains hidden by the mask never log
    for (int n = 0; n < 300; n++) begin
      flips = random_chains() & random_chains();
      unload_shift(random_chains(), flips, flips | random_chains(), 16'($urandom), 16'(n), 10'(n));
    end

    // Random faults, masks and enables
    for (int n = 0; n < 3000; n++) begin
      flips = ($urandom_range(0, 2) == 0) ? random_chains() : (256'(1) << $urandom_range(0, 255));
      unload_shift(random_chains(), flips, random_chains(), 16'($urandom), 16'($urandom),
                   10'($urandom));
    end

    repeat (8) @(posedge clk);
    if (expected_entries.size() != 0) report_error("entries never logged");
    if (overflow) report_error("log overflowed");
    if (entries_checked < faults_injected) report_error("too few entries checked");
    $display("shifts: %0d, entries checked: %0d", shifts, entries_checked);
    lnl_unit_pkg::verdict();
    $finish;
  end

endmodule
