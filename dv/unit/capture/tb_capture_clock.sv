// Unit testbench of the capture clock controller
module tb_capture_clock;
  import lnl_pkg::*;
  import lnl_unit_pkg::order_word;
  import lnl_unit_pkg::random_order;

  localparam realtime PERIOD = 10.0;
  localparam realtime HALF = PERIOD / 2;
  localparam int unsigned MAX_CYCLES = 20000;

  logic                          clk;
  logic                          rst;
  logic        [LNL_DOMAINS-1:0] domain_clk;
  int unsigned                   bursts;
  int unsigned                   pulses_seen;
  int unsigned                   endings_seen;

  lnl_capture_if cap ();

  lnl_unit_clock #(.PERIOD(PERIOD)) u_clock (.clk(clk));

  lnl_unit_domain_monitor #(
      .PERIOD    (PERIOD),
      .MAX_CYCLES(MAX_CYCLES)
  ) u_monitor (
      .domain_clk(domain_clk)
  );

  lnl_capture_clock dut (
      .clk       (clk),
      .rst       (rst),
      .cap       (cap),
      .domain_clk(domain_clk)
  );

  // Drive log and expectations, indexed by cycle
  logic [LNL_DOMAINS-1:0] expected_burst [MAX_CYCLES];
  logic                   drove_rst      [MAX_CYCLES];
  logic                   drove_gated    [MAX_CYCLES];
  logic                   drove_halt     [MAX_CYCLES];
  logic                   drove_shift    [MAX_CYCLES];
  logic                   seen_done      [MAX_CYCLES];
  logic                   seen_pulse     [MAX_CYCLES];
  logic                   expected_ending[MAX_CYCLES];
  logic                   seen_ending    [MAX_CYCLES];
  int                     done_due       [         $];

  function automatic int unsigned cycle_at(realtime t);
    return $rtoi((t - HALF) / PERIOD + 0.001);
  endfunction

  function automatic int unsigned now_cycle();
    return cycle_at($realtime);
  endfunction

  task automatic fail(string why);
    lnl_unit_pkg::fail($sformatf("%s at cycle %0d", why, now_cycle()));
  endtask

  // Status strobes sampled mid-cycle
  always @(negedge clk) begin
    seen_done[now_cycle()]   = cap.burst_done;
    seen_pulse[now_cycle()]  = cap.pulse;
    seen_ending[now_cycle()] = cap.burst_ending;
  end

  // Stimulus helpers: every value is driven just after an edge and held for one cycle
  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  task automatic log_drive();
    int unsigned n;
    n = now_cycle();
    drove_rst[n] = rst;
    drove_gated[n] = cap.gated;
    drove_halt[n] = cap.halt;
    drove_shift[n] = cap.shift;
    // A reset, halt or open gate cancels the rest of a burst, and its ending
    // at once
    if (rst || cap.halt || !cap.gated) begin
      for (int unsigned m = n + 1; m < MAX_CYCLES; m++) begin
        expected_burst[m] = '0;
      end
      for (int unsigned m = n; m < MAX_CYCLES; m++) begin
        expected_ending[m] = 1'b0;
      end
      done_due.delete();
    end
  endtask

  task automatic idle_cycles(int unsigned count);
    repeat (count) begin
      next_cycle();
      cap.shift       = 1'b0;
      cap.burst_start = 1'b0;
      log_drive();
    end
  endtask

  // Reference schedule of a burst requested in cycle x, from the descriptor rules
  task automatic schedule_burst(lnl_desc_t desc, int unsigned x);
    lnl_unit_pkg::pulse_list_t pulses;
    pulses = lnl_unit_pkg::capture_pulses(desc);
    foreach (pulses[i]) expected_burst[x+2+i] |= pulses[i];
    done_due.push_back(x + 2 + pulses.size() - 1);
    expected_ending[x+2+pulses.size()-2] = 1'b1;
  endtask

  // One burst, optionally with the launch shift in the same request cycle
  task automatic run_burst(lnl_desc_t desc, logic with_shift);
    int unsigned x;
    next_cycle();
    x               = now_cycle();
    cap.desc        = desc;
    cap.burst_start = 1'b1;
    cap.shift       = with_shift;
    log_drive();
    schedule_burst(desc, x);
    next_cycle();
    cap.burst_start = 1'b0;
    cap.shift       = 1'b0;
    cap.desc        = lnl_desc_t'($urandom);
    log_drive();
    while (now_cycle() < done_due[0] + 2) begin
      next_cycle();
      log_drive();
    end
    bursts++;
    idle_cycles(2);
  endtask

  function automatic lnl_desc_t make_desc(logic mode, logic [3:0] enable, logic [7:0] pulses_m1,
                                          logic [7:0] order, logic [3:0] gap);
    lnl_desc_t desc;
    desc.mode      = lnl_capture_mode_e'(mode);
    desc.domain_en = enable;
    desc.pulses_m1 = pulses_m1;
    desc.order     = order;
    desc.gap       = gap;
    return desc;
  endfunction

  // Compare the observed pulses with the model over a range of cycles
  task automatic check_range(int unsigned first, int unsigned last);
    logic [LNL_DOMAINS-1:0] want;
    logic                   want_done;
    for (int unsigned n = first; n <= last; n++) begin
      if (drove_rst[n-1] || !drove_gated[n-1]) begin
        want = '1;
      end else begin
        want = (!drove_halt[n-1] && drove_shift[n-1]) ? '1 : expected_burst[n];
        if (!drove_halt[n-1] && drove_shift[n-1] && expected_burst[n] != '0) begin
          fail($sformatf("model overlap of shift and burst in cycle %0d", n));
        end
      end
      if (u_monitor.observed[n] !== want) begin
        fail($sformatf("cycle %0d pulses %b, expected %b", n, u_monitor.observed[n], want));
      end
      if (seen_ending[n] !== expected_ending[n]) begin
        fail($sformatf(
             "cycle %0d burst ending %b, expected %b", n, seen_ending[n], expected_ending[n]));
      end
      if (seen_ending[n] === 1'b1) endings_seen++;
      if (!drove_rst[n-1] && drove_gated[n-1]) begin
        if (seen_pulse[n] !== (want != '0)) begin
          fail($sformatf("cycle %0d pulse report %b", n, seen_pulse[n]));
        end
        if (want != '0) pulses_seen++;
      end
    end
  endtask

  // Check the done strobe lands on the last capture pulse
  task automatic check_done(int unsigned first, int unsigned last, int unsigned due);
    for (int unsigned n = first; n <= last; n++) begin
      if (seen_done[n] !== (n == due)) begin
        fail($sformatf("cycle %0d done %b, due %0d", n, seen_done[n], due));
      end
    end
  endtask

  // A halt or open gates in the cycle before the last pulse: no ending, no
  // last pulse and no done
  task automatic cut_at_ending(lnl_desc_t desc, logic use_halt);
    int unsigned mark;
    int unsigned due;
    mark = now_cycle();
    next_cycle();
    cap.desc        = desc;
    cap.burst_start = 1'b1;
    log_drive();
    schedule_burst(desc, now_cycle());
    due = done_due[0];
    do begin
      next_cycle();
      cap.burst_start = 1'b0;
      if (now_cycle() == due - 1) begin
        cap.halt  = use_halt;
        cap.gated = use_halt;
      end
      log_drive();
    end while (now_cycle() < due - 1);
    if (use_halt) begin
      idle_cycles(2);
      next_cycle();
      cap.gated = 1'b0;
      log_drive();
      next_cycle();
      cap.halt = 1'b0;
      log_drive();
    end
    idle_cycles(3);
    next_cycle();
    cap.gated = 1'b1;
    log_drive();
    idle_cycles(3);
    check_range(mark + 1, now_cycle());
    check_done(mark + 1, now_cycle(), 0);
    if (seen_ending[due-1] !== 1'b0) fail("burst ending under a halt or open gates");
  endtask

  task automatic burst_and_check(lnl_desc_t desc, logic with_shift);
    int unsigned first;
    int unsigned due;
    first = now_cycle() + 1;
    run_burst(desc, with_shift);
    due = done_due.pop_front();
    check_range(first + 1, now_cycle());
    check_done(first, now_cycle(), due);
  endtask

  initial begin
    lnl_desc_t   desc;
    int unsigned mark;
    int unsigned reset_cycle;
    int unsigned halt_cycle;

    bursts          = 0;
    pulses_seen     = 0;
    endings_seen    = 0;
    rst             = 1'b1;
    cap.gated       = 1'b0;
    cap.halt        = 1'b0;
    cap.shift       = 1'b0;
    cap.burst_start = 1'b0;
    cap.desc        = LNL_DESC_W'(0);
    for (int n = 0; n < MAX_CYCLES; n++) begin
      expected_burst[n]  = '0;
      drove_rst[n]       = 1'b1;
      drove_gated[n]     = 1'b0;
      drove_halt[n]      = 1'b0;
      drove_shift[n]     = 1'b0;
      seen_done[n]       = 1'b0;
      seen_pulse[n]      = 1'b0;
      expected_ending[n] = 1'b0;
      seen_ending[n]     = 1'b0;
    end

    // Pass-through in and after reset
    idle_cycles(6);
    next_cycle();
    rst = 1'b0;
    log_drive();
    idle_cycles(10);
    check_range(2, now_cycle());

    // Closed gates and shift pulses
    mark = now_cycle();
    next_cycle();
    cap.gated = 1'b1;
    log_drive();
    for (int i = 0; i < 12; i++) begin
      next_cycle();
      cap.shift = (i % 4 == 1);
      log_drive();
    end
    idle_cycles(3);
    check_range(mark + 1, now_cycle());

    // Descriptor fields at their limits
    for (int mode = 0; mode < 2; mode++) begin
      for (int p = 0; p < 4; p++) begin
        burst_and_check(make_desc(mode[0], 4'hF, {4{2'(p)}}, order_word(0, 1, 2, 3), 4'd0),
                        mode[0]);
        burst_and_check(make_desc(mode[0], 4'hF, {4{2'(p)}}, order_word(3, 2, 1, 0), 4'd15),
                        mode[0]);
      end
      for (int d = 0; d < LNL_DOMAINS; d++) begin
        for (int p = 0; p < 4; p++) begin
          burst_and_check(make_desc(mode[0], 4'(1 << d), {4{2'(p)}}, random_order(), 4'd15),
                          mode[0]);
        end
      end
    end

    // Every order with every gap
    for (int a = 0; a < 4; a++) begin
      for (int b = 0; b < 4; b++) begin
        for (int c = 0; c < 4; c++) begin
          if (a != b && a != c && b != c) begin
            for (int g = 0; g < 16; g += 5) begin
              burst_and_check(make_desc(
                              1'b0, 4'hF, 8'($urandom), order_word(a, b, c, 6 - a - b - c), 4'(g)),
                              1'b0);
            end
          end
        end
      end
    end

    // Random descriptors, LOC and LOS, with and without a launch shift
    repeat (300) begin
      desc = make_desc(1'($urandom), 4'($urandom_range(15, 1)), 8'($urandom), random_order(),
                       4'($urandom));
      burst_and_check(desc, desc.mode == LNL_CAPTURE_LOS ? 1'($urandom) : 1'b0);
    end

    // Halt in the middle of a burst
    repeat (20) begin
      mark = now_cycle();
      desc = make_desc(1'($urandom), 4'hF, 8'hFF, random_order(), 4'($urandom));
      next_cycle();
      cap.desc        = desc;
      cap.burst_start = 1'b1;
      log_drive();
      schedule_burst(desc, now_cycle());
      next_cycle();
      cap.burst_start = 1'b0;
      log_drive();
      idle_cycles($urandom_range(8, 0));
      next_cycle();
      halt_cycle = now_cycle();
      cap.halt   = 1'b1;
      log_drive();
      idle_cycles(4);
      next_cycle();
      cap.gated = 1'b0;
      log_drive();
      next_cycle();
      cap.halt = 1'b0;
      log_drive();
      idle_cycles(4);
      check_range(mark + 1, now_cycle());
      for (int unsigned n = halt_cycle + 2; n < halt_cycle + 6; n++) begin
        if (u_monitor.observed[n] != '0) fail("pulse after a halt");
      end
      done_due.delete();
      next_cycle();
      cap.gated = 1'b1;
      log_drive();
      idle_cycles(3);
    end

    // Reset in the middle of a burst, then a burst in the first cycle after it
    repeat (20) begin
      mark = now_cycle();
      desc = make_desc(1'($urandom), 4'hF, 8'hFF, random_order(), 4'($urandom));
      next_cycle();
      cap.desc        = desc;
      cap.burst_start = 1'b1;
      log_drive();
      schedule_burst(desc, now_cycle());
      next_cycle();
      cap.burst_start = 1'b0;
      log_drive();
      idle_cycles($urandom_range(8, 0));
      next_cycle();
      reset_cycle = now_cycle();
      rst         = 1'b1;
      cap.gated   = 1'b0;
      log_drive();
      idle_cycles($urandom_range(3, 0));
      next_cycle();
      rst       = 1'b0;
      cap.gated = 1'b1;
      log_drive();
      done_due.delete();
      desc = make_desc(1'($urandom), 4'($urandom_range(15, 1)), 8'($urandom), random_order(),
                       4'($urandom));
      cap.desc = desc;
      cap.burst_start = 1'b1;
      log_drive();
      schedule_burst(desc, now_cycle());
      next_cycle();
      cap.burst_start = 1'b0;
      log_drive();
      while (now_cycle() < done_due[0] + 2) begin
        next_cycle();
        log_drive();
      end
      check_range(mark + 1, now_cycle());
      check_done(reset_cycle + 1, now_cycle(), done_due.pop_front());
      if (u_monitor.observed[reset_cycle+1] != '1) fail("gates not open right after reset");
    end

    // Halt or open gates in the cycle that would carry the ending, for one-pulse,
    // LOC and uneven LOS bursts
    for (int cut = 0; cut < 2; cut++) begin
      cut_at_ending(make_desc(1'b0, 4'h4, 8'h00, order_word(2, 0, 1, 3), 4'd0), cut[0]);
      cut_at_ending(make_desc(1'b0, 4'hB, 8'h9C, order_word(3, 1, 0, 2), 4'd6), cut[0]);
      cut_at_ending(make_desc(1'b1, 4'hE, 8'h4D, order_word(0, 1, 2, 3), 4'd0), cut[0]);
      cut_at_ending(make_desc(1'b1, 4'h1, 8'h00, order_word(0, 1, 2, 3), 4'd0), cut[0]);
    end

    // Back to pass-through
    mark = now_cycle();
    next_cycle();
    cap.gated = 1'b0;
    log_drive();
    idle_cycles(10);
    check_range(mark + 1, now_cycle());

    $display("bursts %0d, gated pulse cycles %0d, cycles %0d", bursts, pulses_seen, now_cycle());
    $display("burst endings %0d", endings_seen);
    if (bursts < 400 || pulses_seen < 1000 || endings_seen < 400) begin
      fail("too little traffic");
    end
    lnl_unit_pkg::verdict();
    $finish;
  end

endmodule
