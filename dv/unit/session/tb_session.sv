// Unit testbench of the session controller
module tb_session;
  import lnl_pkg::*;

  logic                           clk;
  logic                           rst;
  logic                           start_req;
  logic                           abort_req;
  logic                           clear_req;
  lnl_cfg_t                       cfg;
  lnl_geometry_t                  active_geometry;
  logic                           sync_hit;
  logic                           error_valid;
  lnl_error_e                     error_code;
  logic                           shift_tick;
  logic                           stall_tick;
  logic                           pattern_end;
  logic          [LNL_LFSR_W-1:0] misr;
  logic                           response_fail;
  logic                           reader_idle;

  logic                           armed;
  logic                           running;
  logic                           done;
  logic                           pass;
  logic                           fail;
  lnl_error_e                     error;
  logic                           lbist_match;
  logic                           final_match;
  logic          [          63:0] cycles;
  logic          [          31:0] patterns;
  logic          [          31:0] stalls;
  logic          [          31:0] shifts;
  logic          [LNL_LFSR_W-1:0] lbist_misr;

  int unsigned                    cycle;
  int unsigned                    errors;
  int unsigned                    sessions;

  lnl_session_if session ();
  lnl_resp_if resp ();

  lnl_session_controller dut (
      .clk            (clk),
      .rst            (rst),
      .session        (session),
      .start_req      (start_req),
      .abort_req      (abort_req),
      .clear_req      (clear_req),
      .cfg            (cfg),
      .active_geometry(active_geometry),
      .sync_hit       (sync_hit),
      .error_valid    (error_valid),
      .error_code     (error_code),
      .reader_idle    (reader_idle),
      .shift_tick     (shift_tick),
      .stall_tick     (stall_tick),
      .pattern_end    (pattern_end),
      .resp           (resp),
      .misr           (misr),
      .response_fail  (response_fail),
      .armed          (armed),
      .running        (running),
      .done           (done),
      .pass           (pass),
      .fail           (fail),
      .error          (error),
      .lbist_match    (lbist_match),
      .final_match    (final_match),
      .cycles         (cycles),
      .patterns       (patterns),
      .stalls         (stalls),
      .shifts         (shifts),
      .lbist_misr     (lbist_misr)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Cycle 1 is the first cycle with rst low
  always @(posedge clk) begin
    if (!rst) begin
      cycle++;
    end
  end

  // Phase of cycle n is (n - 1) mod 4
  always @(posedge clk) begin
    #0.1;
    if (!rst && cycle >= 1 && session.phase != 2'((cycle - 1) % 4)) begin
      report_error($sformatf("phase %0d in cycle %0d", session.phase, cycle));
    end
  end

  function automatic logic [63:0] random64();
    return {$urandom, $urandom};
  endfunction

  task automatic report_error(string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    errors++;
    if (errors > 10) begin
      $fatal(1, "too many errors");
    end
  endtask

  task automatic expect_bit(string name, logic value, logic expected);
    if (value !== expected) begin
      report_error($sformatf("%s is %b, expected %b", name, value, expected));
    end
  endtask

  // Next cycle: pulses drop and the MISR takes a fresh random value
  task automatic step();
    @(posedge clk);
    #0.2;
    start_req        = 1'b0;
    abort_req        = 1'b0;
    clear_req        = 1'b0;
    sync_hit         = 1'b0;
    error_valid      = 1'b0;
    error_code       = LNL_ERR_NONE;
    shift_tick       = 1'b0;
    stall_tick       = 1'b0;
    pattern_end      = 1'b0;
    resp.valid       = 1'b0;
    resp.lbist_end   = 1'($urandom);
    resp.final_shift = 1'($urandom);
    misr             = random64();
  endtask

  task automatic go_to(int unsigned n);
    if (cycle > n) begin
      report_error($sformatf("cannot go back to cycle %0d", n));
    end
    while (cycle < n) begin
      step();
    end
  endtask

  function automatic int unsigned next_phase(int unsigned from, int unsigned phase);
    int unsigned n;
    n = from;
    while ((n - 1) % 4 != phase) begin
      n++;
    end
    return n;
  endfunction

  task automatic apply_reset(int unsigned length);
    rst = 1'b1;
    repeat (length) step();
    @(posedge clk);
    #0.2;
    rst   = 1'b0;
    cycle = 1;
    step_inputs_idle();
  endtask

  task automatic step_inputs_idle();
    start_req     = 1'b0;
    abort_req     = 1'b0;
    clear_req     = 1'b0;
    sync_hit      = 1'b0;
    error_valid   = 1'b0;
    error_code    = LNL_ERR_NONE;
    shift_tick    = 1'b0;
    stall_tick    = 1'b0;
    pattern_end   = 1'b0;
    resp.valid    = 1'b0;
    response_fail = 1'b0;
  endtask

  // Request a start now and sync on the first phase-2 cycle at or after
  // sync_from; returns S
  task automatic start_session(int unsigned sync_from, output int unsigned start_cycle);
    int unsigned   hit;
    lnl_geometry_t geometry;
    start_req = 1'b1;
    step();
    expect_bit("armed after request", armed, 1'b1);
    hit = next_phase((sync_from > cycle) ? sync_from : cycle, 2);
    go_to(hit);
    expect_bit("start before sync", session.start, 1'b0);
    sync_hit = 1'b1;
    step();
    start_cycle = cycle;
    geometry = '{
        chain_count: 9'($urandom_range(1, 256)),
        chain_length: 11'($urandom_range(1, 1024))
    };
    active_geometry = geometry;
    expect_bit("start in S", session.start, 1'b1);
    expect_bit("armed in S", armed, 1'b1);
    expect_bit("running in S", running, 1'b0);
    step();
    active_geometry = '{chain_count: 9'($urandom), chain_length: 11'($urandom)};
    expect_bit("start after S", session.start, 1'b0);
    expect_bit("running in S+1", running, 1'b1);
    expect_bit("armed in S+1", armed, 1'b0);
    expect_bit("done in S+1", done, 1'b0);
    if (session.lbist_geometry !== geometry) report_error("LBIST geometry not latched in S");
    if (session.lbist_patterns !== cfg.lbist_patterns) report_error("LBIST pattern count");
    if (cycles !== 64'd1 || patterns !== 0 || stalls !== 0 || shifts !== 0) begin
      report_error("counters not cleared at S");
    end
    sessions++;
  endtask

  int unsigned tally_shifts;
  int unsigned tally_stalls;
  int unsigned tally_patterns;

  // Random shift, stall and pattern-end events up to cycle last
  task automatic traffic(int unsigned last);
    while (cycle < last) begin
      if ((cycle - 1) % 4 == 2 && $urandom_range(0, 3) != 0) begin
        shift_tick = 1'b1;
        tally_shifts++;
      end else if ((cycle - 1) % 4 == 0 && $urandom_range(0, 4) == 0) begin
        stall_tick = 1'b1;
        tally_stalls++;
      end
      if ($urandom_range(0, 19) == 0) begin
        pattern_end = 1'b1;
        tally_patterns++;
      end
      if (!running) report_error("running dropped during traffic");
      step();
    end
  endtask

  // Unload shift response with its pulse in cycle pulse
  task automatic unload_response(int unsigned pulse, bit lbist_end, bit final_shift);
    go_to(pulse + 1);
    resp.valid       = 1'b1;
    resp.lbist_end   = lbist_end;
    resp.final_shift = final_shift;
  endtask

  // A full session with LBIST and final golden compares
  task automatic normal_session(int unsigned lbist_patterns, bit lbist_good, bit final_good,
                                bit response_bad);
    int unsigned s;
    int unsigned k;
    int unsigned f;
    logic [63:0] lbist_value;
    logic [63:0] final_value;
    bit expect_pass;
    cfg.lbist_patterns = 16'(lbist_patterns);
    cfg.golden_lbist   = random64();
    cfg.golden_final   = random64();
    cfg.watchdog       = '0;
    tally_shifts       = 0;
    tally_stalls       = 0;
    tally_patterns     = 0;
    start_session(cycle + $urandom_range(0, 9), s);

    // LBIST compare
    k = next_phase(cycle + $urandom_range(10, 40), 2);
    traffic(k + 1);
    unload_response(k, 1'b1, 1'b0);
    step();
    lbist_value = lbist_good ? cfg.golden_lbist : random64();
    misr = lbist_value;
    step();
    if (lbist_patterns != 0) begin
      if (lbist_misr !== lbist_value) report_error("LBIST signature not read in k + 2");
      expect_bit("lbist_match", lbist_match, lbist_good);
    end

    // Final compare
    k = next_phase(cycle + $urandom_range(10, 60), 2);
    traffic(k + 1);
    if (response_bad) begin
      response_fail = 1'b1;
    end
    unload_response(k, 1'b0, 1'b1);
    step();
    f = cycle;
    final_value = final_good ? cfg.golden_final : random64();
    misr = final_value;
    expect_bit("done before F + 1", done, 1'b0);
    expect_bit("running in F", running, 1'b1);
    step();
    expect_pass = final_good && (lbist_good || lbist_patterns == 0) && !response_bad;
    expect_bit("done in F + 1", done, 1'b1);
    expect_bit("pass", pass, expect_pass);
    expect_bit("fail", fail, !expect_pass);
    expect_bit("final_match", final_match, final_good);
    expect_bit("running after F", running, 1'b0);
    if (error !== LNL_ERR_NONE) report_error("error code after a normal end");
    if (cycles !== 64'(f - s))
      report_error($sformatf("cycles %0d, expected F - S = %0d", cycles, f - s));
    if (shifts !== tally_shifts)
      report_error($sformatf("shifts %0d, expected %0d", shifts, tally_shifts));
    if (stalls !== tally_stalls)
      report_error($sformatf("stalls %0d, expected %0d", stalls, tally_stalls));
    if (patterns !== tally_patterns) begin
      report_error($sformatf("patterns %0d, expected %0d", patterns, tally_patterns));
    end

    // Nothing counts once the session has ended
    response_fail = 1'b0;
    repeat (8) begin
      shift_tick  = 1'b1;
      stall_tick  = 1'b1;
      pattern_end = 1'b1;
      step();
    end
    if (shifts !== tally_shifts || cycles !== 64'(f - s)) report_error("counters moved after done");
    expect_bit("done held", done, 1'b1);
  endtask

  // A session stopped by an error in cycle e
  task automatic check_stop(int unsigned e, lnl_error_e code);
    go_to(e + 1);
    expect_bit("stop in e + 1", session.stop, 1'b1);
    expect_bit("done in e + 1", done, 1'b0);
    step();
    expect_bit("done in e + 2", done, 1'b1);
    expect_bit("running in e + 2", running, 1'b0);
    expect_bit("pass after error", pass, 1'b0);
    expect_bit("fail after error", fail, 1'b0);
    if (error !== code) report_error($sformatf("error code %0d, expected %0d", error, code));
  endtask

  int unsigned s;
  int unsigned e;
  int unsigned w;

  initial begin
    errors           = 0;
    sessions         = 0;
    cycle            = 0;
    cfg              = '0;
    active_geometry  = '0;
    misr             = '0;
    reader_idle      = 1'b1;
    resp.compare     = 1'b0;
    resp.data        = '0;
    resp.expected    = '0;
    resp.enable      = '0;
    resp.pattern     = '0;
    resp.slice       = '0;
    resp.last_shift  = 1'b0;
    resp.lbist_end   = 1'b0;
    resp.final_shift = 1'b0;
    step_inputs_idle();
    rst = 1'b1;
    repeat (3) @(posedge clk);
    #0.2;
    rst   = 1'b0;
    cycle = 1;

    // Idle after reset
    expect_bit("armed after reset", armed, 1'b0);
    expect_bit("running after reset", running, 1'b0);
    expect_bit("done after reset", done, 1'b0);

    // Sync hits with no start request
    repeat (5) begin
      go_to(next_phase(cycle + 1, 2));
      sync_hit = 1'b1;
      step();
      expect_bit("start without arm", session.start, 1'b0);
      expect_bit("armed without request", armed, 1'b0);
    end

    // Sync hit outside phase 2 while armed
    start_req = 1'b1;
    step();
    go_to(next_phase(cycle, 1));
    sync_hit = 1'b1;
    step();
    expect_bit("start on a phase-1 hit", session.start, 1'b0);
    step();
    expect_bit("start on a phase-1 hit", session.start, 1'b0);
    expect_bit("still armed", armed, 1'b1);
    // Disarm by abort, which ends with the abort code
    abort_req = 1'b1;
    e = cycle;
    check_stop(e, LNL_ERR_ABORT);
    expect_bit("armed after abort", armed, 1'b0);
    clear_req = 1'b1;
    step();
    expect_bit("done after clear", done, 1'b0);
    if (error !== LNL_ERR_NONE) report_error("error after clear");

    // Sessions with every outcome
    normal_session(3, 1, 1, 0);
    normal_session(0, 0, 1, 0);
    normal_session(2, 0, 1, 0);
    normal_session(5, 1, 0, 0);
    normal_session(1, 1, 1, 1);
    for (int n = 0; n < 20; n++) begin
      normal_session($urandom_range(0, 3), 1'($urandom), 1'($urandom), 1'($urandom_range(0, 3
                     ) == 0));
    end

    // Clear while running has no effect, after the session it clears
    cfg.watchdog = '0;
    start_session(cycle, s);
    traffic(cycle + 20);
    clear_req = 1'b1;
    step();
    if (cycles !== 64'(cycle - s)) report_error("clear while running changed cycles");
    start_req = 1'b1;
    step();
    expect_bit("start while running re-arms", armed, 1'b0);
    abort_req = 1'b1;
    check_stop(cycle, LNL_ERR_ABORT);
    clear_req = 1'b1;
    step();
    expect_bit("done after clear", done, 1'b0);
    if (error !== LNL_ERR_NONE || cycles !== 0 || shifts !== 0) begin
      report_error("clear left status");
    end
    if (stalls !== 0 || patterns !== 0) begin
      report_error("clear left counters");
    end

    // Watchdog timeout in cycle S + W
    for (int n = 0; n < 6; n++) begin
      w = (n == 0) ? 1 : $urandom_range(2, 90);
      cfg.watchdog = w;
      start_session(cycle, s);
      e = s + w;
      go_to(e);
      expect_bit("stop before timeout", session.stop, 1'b0);
      check_stop(e, LNL_ERR_TIMEOUT);
    end
    cfg.watchdog = '0;

    // Decode errors and abort in mid-session; a later error keeps the first code
    for (int n = 0; n < 10; n++) begin
      lnl_error_e code;
      code = (n % 3 == 0) ? LNL_ERR_PROFILE : LNL_ERR_FRAMING;
      start_session(cycle, s);
      traffic(cycle + $urandom_range(1, 50));
      e = cycle;
      if (n % 4 == 3) begin
        abort_req = 1'b1;
        code = LNL_ERR_ABORT;
      end else begin
        error_valid = 1'b1;
        error_code  = code;
      end
      step();
      error_valid = 1'b1;
      error_code  = LNL_ERR_FRAMING;
      abort_req   = 1'b1;
      check_stop(e, code);
      repeat (3) step();
      if (error !== code) report_error("a later error changed the code");
    end

    // Error in the final compare cycle wins over the compare
    cfg.lbist_patterns = '0;
    start_session(cycle, s);
    e = next_phase(cycle + 12, 2);
    unload_response(e, 1'b0, 1'b1);
    step();
    misr = cfg.golden_final;
    abort_req = 1'b1;
    check_stop(cycle, LNL_ERR_ABORT);

    // Decode errors are ignored while only armed, abort in cycle S stops
    clear_req = 1'b1;
    step();
    start_req = 1'b1;
    step();
    repeat (6) begin
      error_valid = 1'b1;
      error_code  = LNL_ERR_FRAMING;
      step();
    end
    expect_bit("armed after a decode error", armed, 1'b1);
    expect_bit("done after a decode error", done, 1'b0);
    go_to(next_phase(cycle, 2));
    sync_hit = 1'b1;
    step();
    expect_bit("start", session.start, 1'b1);
    abort_req = 1'b1;
    check_stop(cycle, LNL_ERR_ABORT);

    // Done waits for the reader to drain after an error
    start_session(cycle, s);
    traffic(cycle + 15);
    reader_idle = 1'b0;
    abort_req = 1'b1;
    e = cycle;
    step();
    expect_bit("stop in e + 1", session.stop, 1'b1);
    repeat ($urandom_range(
        3, 30
    )) begin
      step();
      expect_bit("done while draining", done, 1'b0);
      expect_bit("running while draining", running, 1'b1);
    end
    reader_idle = 1'b1;
    step();
    expect_bit("done after drain", done, 1'b1);
    if (error !== LNL_ERR_ABORT) report_error("error code after drain");

    // Done and the verdict wait for the drain after the final compare
    cfg.lbist_patterns = '0;
    cfg.golden_final   = random64();
    start_session(cycle, s);
    e = next_phase(cycle + 20, 2);
    traffic(e + 1);
    reader_idle = 1'b0;
    unload_response(e, 1'b0, 1'b1);
    step();
    misr = cfg.golden_final;
    w = cycle;
    repeat ($urandom_range(
        3, 30
    )) begin
      step();
      abort_req = 1'b1;
      expect_bit("done while draining", done, 1'b0);
    end
    step();
    reader_idle = 1'b1;
    step();
    expect_bit("done after drain", done, 1'b1);
    expect_bit("pass after drain", pass, 1'b1);
    expect_bit("fail after drain", fail, 1'b0);
    if (error !== LNL_ERR_NONE) report_error("abort while draining raised an error");
    if (cycles !== 64'(w - s)) report_error("cycle count after drain");

    // Reset in mid-session, then a start request in the first cycle after it
    start_session(cycle, s);
    traffic(cycle + 17);
    apply_reset(3);
    expect_bit("armed after mid-session reset", armed, 1'b0);
    expect_bit("running after mid-session reset", running, 1'b0);
    expect_bit("done after mid-session reset", done, 1'b0);
    if (cycles !== 0 || shifts !== 0 || error !== LNL_ERR_NONE)
      report_error("status survived reset");
    if (session.phase !== 2'd0) report_error("phase not 0 in cycle 1");
    normal_session(1, 1, 1, 0);

    // Reset while armed and a start in cycle 1 after it
    start_req = 1'b1;
    step();
    apply_reset(2);
    expect_bit("armed after reset", armed, 1'b0);
    normal_session(0, 1, 1, 0);

    step();
    if (sessions < 40) report_error("too few sessions");
    if (errors == 0) begin
      $display("sessions run: %0d", sessions);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
