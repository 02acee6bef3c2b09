// Unit testbench of the scan sequencer and the capture clock controller
module tb_scan_sequencer;
  import lnl_pkg::*;

  localparam realtime PERIOD = 10.0;
  localparam realtime HALF = PERIOD / 2;
  localparam int unsigned MAX_CYCLES = 400000;
  localparam int unsigned HORIZON = 100000;

  typedef struct {
    lnl_record_t record;
    int unsigned ready;
  } record_item_t;

  typedef struct {
    logic [LNL_CHAINS-1:0] data;
    int unsigned           ready;
    // Cycles ahead of ready from which the fill forecast is exact
    int unsigned           lead;
  } slice_item_t;

  typedef struct {
    logic [31:0] word;
    int unsigned ready;
  } expect_item_t;

  // Scenario settings
  string                           scenario;
  int unsigned                     setup;
  int unsigned                     hold;
  int unsigned                     lbist_count;
  logic                            lbist_only;
  lnl_geometry_t                   lbist_geometry;
  int unsigned                     slice_delay_max;
  int unsigned                     record_delay_max;
  int unsigned                     expect_delay_min;
  int unsigned                     expect_delay_max;
  int                              error_after;
  int                              reset_after;
  // Start the next session while this one may still be in its final hold
  logic                            restart_early;
  int unsigned                     restart_delay_max;
  int unsigned                     compare_from;
  // Scan-enable pipeline depth Q of the session, and the offset of a launch
  // slice's ready cycle or of a stop from the launch in the directed cases
  int unsigned                     pipe;
  int                              pipe_cycle;
  int                              ready_offset;
  int unsigned                     ready_lead;
  int                              stop_offset;
  // Diagnosis patterns: their chain count and length, every stream pattern
  // diagnosed, chains whose polarity is written wrong, and the pass and shift
  // after which a stop is raised (no stop for a negative pass), at the last
  // shift of a pass if asked, and a fixed delay of that stop (random for 0)
  int unsigned                     diag_chains;
  int unsigned                     diag_length;
  logic                            diag_all;
  logic          [ LNL_CHAINS-1:0] polarity_error;
  int                              stop_pass;
  int unsigned                     stop_shift;
  logic                            pass_end_stop;
  int unsigned                     stop_delay;

  logic                            clk;
  logic                            rst;
  lnl_cfg_t                        cfg;
  logic          [ LNL_CHAINS-1:0] scan_in;
  logic          [ LNL_CHAINS-1:0] scan_out;
  logic                            scan_enable;
  logic                            shift_tick;
  logic                            stall_tick;
  logic          [LNL_DOMAINS-1:0] domain_clk;
  logic          [LNL_PHASE_W-1:0] phase;

  lnl_session_if session ();
  lnl_slice_if slice ();
  lnl_record_if rec ();
  lnl_expect_if expect_q ();
  lnl_capture_if cap ();
  lnl_unload_if unload ();
  lnl_tp_if tp ();

  lnl_scan_sequencer dut (
      .clk        (clk),
      .rst        (rst),
      .session    (session),
      .cfg        (cfg),
      .slice      (slice),
      .rec        (rec),
      .expect_q   (expect_q),
      .cap        (cap),
      .unload     (unload),
      .tp         (tp),
      .scan_out   (scan_out),
      .scan_in    (scan_in),
      .scan_enable(scan_enable),
      .shift_tick (shift_tick),
      .stall_tick (stall_tick)
  );

  lnl_capture_clock u_clocks (
      .clk       (clk),
      .rst       (rst),
      .cap       (cap),
      .domain_clk(domain_clk)
  );

  lnl_unit_clock #(.PERIOD(PERIOD)) u_clock (.clk(clk));

  lnl_unit_domain_monitor #(
      .PERIOD    (PERIOD),
      .MAX_CYCLES(MAX_CYCLES)
  ) u_monitor (
      .domain_clk(domain_clk)
  );

  // Expected and observed events per cycle
  logic         [LNL_DOMAINS-1:0] exp_pulse       [MAX_CYCLES];
  logic                           exp_enable      [MAX_CYCLES];
  logic                           obs_enable      [MAX_CYCLES];
  logic                           exp_take        [MAX_CYCLES];
  logic                           obs_take        [MAX_CYCLES];
  logic                           exp_rec_pop     [MAX_CYCLES];
  logic                           obs_rec_pop     [MAX_CYCLES];
  logic                           exp_exp_pop     [MAX_CYCLES];
  logic                           obs_exp_pop     [MAX_CYCLES];
  logic                           exp_sample      [MAX_CYCLES];
  logic                           obs_sample      [MAX_CYCLES];
  logic                           exp_shift       [MAX_CYCLES];
  logic                           obs_shift       [MAX_CYCLES];
  logic                           exp_stall       [MAX_CYCLES];
  logic                           obs_stall       [MAX_CYCLES];
  logic                           exp_ending      [MAX_CYCLES];
  // First-load strobe with its pattern word {lbist, pattern, entry}, and the flush
  logic                           exp_tp_load     [MAX_CYCLES];
  logic                           obs_tp_load     [MAX_CYCLES];
  logic         [           19:0] exp_tp_word     [MAX_CYCLES];
  logic         [           19:0] obs_tp_word     [MAX_CYCLES];
  logic                           exp_tp_flush    [MAX_CYCLES];
  logic                           obs_tp_flush    [MAX_CYCLES];

  int unsigned                    cycle;
  int unsigned                    shifts_total;
  int unsigned                    stalls_total;
  int unsigned                    samples_checked;
  int unsigned                    patterns_done;
  int unsigned                    los_launches;
  int unsigned                    loc_captures;
  int unsigned                    overlaps;
  int unsigned                    alone_unloads;
  int unsigned                    launch_stalls;
  int unsigned                    commits;
  int unsigned                    slices_made;
  int unsigned                    tp_loads;
  int unsigned                    tp_lbist_loads;
  int unsigned                    tp_flushes;

  // Producers
  record_item_t                   stream_records  [         $];
  record_item_t                   record_queue    [         $];
  slice_item_t                    slice_queue     [         $];
  expect_item_t                   expect_queue    [         $];
  int unsigned                    records_left;
  logic                           producing;

  function automatic int unsigned cycle_at(realtime t);
    return $rtoi((t - HALF) / PERIOD + 0.001);
  endfunction

  task automatic fail(string why);
    lnl_unit_pkg::fail($sformatf("%s (cycle %0d)", why, cycle_at($realtime)));
  endtask

  // Phase counter, phase 0 in the first cycle out of reset
  always_ff @(posedge clk) begin
    if (rst) begin
      phase <= '0;
    end else begin
      phase <= phase + 1'b1;
    end
  end

  assign session.phase = phase;

  // Producers present their head from the cycle it is ready and drop it on a pop
  logic pop_slice;
  logic pop_record;
  logic pop_expect;

  always @(negedge clk) begin
    pop_slice  = slice.take;
    pop_record = rec.pop;
    pop_expect = expect_q.pop;
    if (slice.take && !slice.valid) fail("slice taken from an empty slot");
    if (rec.pop && !rec.valid) fail("record popped from an empty queue");
    if (expect_q.pop && !expect_q.valid) fail("expect word popped from an empty queue");
  end

  always @(posedge clk) begin
    int unsigned now;
    int unsigned last_ready;
    #1;
    now = cycle_at($realtime);
    if (pop_slice && slice_queue.size() > 0) void'(slice_queue.pop_front());
    if (pop_record && record_queue.size() > 0) void'(record_queue.pop_front());
    if (pop_expect && expect_queue.size() > 0) void'(expect_queue.pop_front());
    pop_slice  = 1'b0;
    pop_record = 1'b0;
    pop_expect = 1'b0;
    if (producing) begin
      while (slice_queue.size() < 2) begin
        slice_item_t item;
        last_ready = slice_queue.size() > 0 ? slice_queue[$].ready : now;
        item.lead  = LNL_SE_PIPE_MAX;
        if (pipe >= 2 && slices_made < lbist_count * lbist_geometry.chain_length) begin
          // LBIST slices keep the assembler's pace, one slice a tick
          item.ready = last_ready > now ? last_ready : now;
        end else if (ready_offset >= 0 && slices_made % 4 == 3) begin
          // Launch slice of a chain-length-4 pattern: its tick would be
          // decided in now + 7, so it is full from L - Q - 2 + offset. The
          // forecast sees it ready_lead cycles ahead (1 for a decoder-bound
          // slice).
          item.ready = now + 7 - pipe + ready_offset;
          item.lead  = ready_lead;
        end else begin
          item.ready = (last_ready > now ? last_ready : now) + $urandom_range(slice_delay_max, 0);
          if (pipe != 0) item.lead = $urandom_range(LNL_SE_PIPE_MAX, 0);
        end
        for (int w = 0; w < LNL_CHAINS / 32; w++) item.data[32*w+:32] = $urandom;
        slice_queue.push_back(item);
        slices_made++;
      end
      while (record_queue.size() < LNL_REC_DEPTH && stream_records.size() > 0) begin
        record_item_t item;
        item       = stream_records.pop_front();
        item.ready = now + $urandom_range(record_delay_max, 0);
        record_queue.push_back(item);
      end
      while (expect_queue.size() < LNL_EXPECT_DEPTH) begin
        expect_item_t item;
        last_ready = expect_queue.size() > 0 ? expect_queue[$].ready : now;
        item.ready = (last_ready > now ? last_ready : now) +
            $urandom_range(expect_delay_max, expect_delay_min);
        item.word = $urandom;
        expect_queue.push_back(item);
      end
    end
    slice.valid    = slice_queue.size() > 0 && slice_queue[0].ready <= now;
    slice.fill_cycles = LNL_FILL_LATE;
    if (slice_queue.size() > 0) begin
      if (slice_queue[0].ready <= now) begin
        slice.fill_cycles = '0;
      end else if (slice_queue[0].ready - now <= slice_queue[0].lead
                   && slice_queue[0].ready - now < LNL_FILL_LATE) begin
        slice.fill_cycles = LNL_FILL_CYCLES_W'(slice_queue[0].ready - now);
      end
    end
    slice.data     = slice_queue.size() > 0 ? slice_queue[0].data : '0;
    rec.valid      = record_queue.size() > 0 && record_queue[0].ready <= now;
    rec.record     = record_queue.size() > 0 ? record_queue[0].record : '0;
    expect_q.valid = expect_queue.size() > 0 && expect_queue[0].ready <= now;
    expect_q.word  = expect_queue.size() > 0 ? expect_queue[0].word : '0;
  end

  // Partition model: Q stages on clk between scan_enable and the scan flops,
  // reset with the core
  logic [LNL_SE_PIPE_MAX:1] stage;
  logic                     enable_at_flops;

  always_ff @(posedge clk) begin
    if (rst) begin
      stage <= '0;
    end else begin
      stage <= {stage[LNL_SE_PIPE_MAX-1:1], scan_enable};
    end
  end

  assign enable_at_flops = (pipe == 0) ? scan_enable : stage[pipe];

  seq_chain_model u_chains (
      .clk            (clk),
      .domain_clk     (domain_clk),
      .enable_at_flops(enable_at_flops),
      .scan_in        (scan_in),
      .scan_out       (scan_out)
  );

  // The capture clock's burst_ending against the expected pulses: high in
  // the cycle before a burst's last pulse, low under halt and in reset
  always @(negedge clk) begin
    if (cap.burst_ending !== (exp_ending[cycle_at($realtime)] && !session.stop && !rst)) begin
      fail($sformatf("burst_ending %b", cap.burst_ending));
    end
  end

  // Port sampling in the middle of each cycle. Scan enable is compared at
  // the flops.
  logic reset_before = 1'b0;

  always @(negedge clk) begin
    cycle               = cycle_at($realtime);
    obs_enable[cycle]   = enable_at_flops;
    obs_take[cycle]     = slice.take;
    obs_rec_pop[cycle]  = rec.pop;
    obs_exp_pop[cycle]  = expect_q.pop;
    obs_sample[cycle]   = unload.sample;
    obs_shift[cycle]    = shift_tick;
    obs_stall[cycle]    = stall_tick;
    obs_tp_load[cycle]  = tp.load;
    obs_tp_word[cycle]  = {tp.lbist, tp.pattern, tp.entry};
    obs_tp_flush[cycle] = tp.flush;
    // A stream pattern's first load pops its record, an LBIST one pops nothing
    if (rec.pop !== (tp.load && !tp.lbist)) begin
      fail($sformatf("record pop %b with first-load strobe %b lbist %b", rec.pop, tp.load, tp.lbist
           ));
    end
    if (reset_before && (scan_in != '0 || scan_enable)) begin
      fail("scan_in or scan_enable not cleared in reset");
    end
    reset_before = rst;
    if (trace_from != 0 && cycle >= trace_from && cycle < trace_from + 40) begin
      $display("trace %0d phase %0d state %0d se %b shift %b burst %b pulse %b stop %b", cycle,
               phase, dut.state, scan_enable, cap.shift, cap.burst_start, cap.pulse, session.stop);
    end
  end

  int unsigned trace_from = 0;
  int unsigned verbose = 0;
  initial void'($value$plusargs("trace_from=%d", trace_from));

  // Reference model of the scan sequencing rules
  typedef struct {
    lnl_record_t record;
    logic        lbist_final;
  } pattern_t;

  typedef struct {
    int unsigned           cycle;
    logic [LNL_CHAINS-1:0] scan_in;
    logic sample;
    logic [LNL_CHAINS-1:0] mask;
    logic                  compare;
    logic [31:0]           expect_word;
    logic [15:0]           pattern;
    int unsigned           slice;
    logic                  diagnose;
    int unsigned           pass;
    logic                  recirculate;
    logic                  last_shift;
    logic                  lbist_end;
    logic                  final_shift;
    // scan_out before the pulse edge, from the chains' captured cells
    logic [LNL_CHAINS-1:0] view;
  } shift_check_t;

  // After a recirculating pass every chain holds its capture again
  typedef struct {
    int unsigned cycle;
    int unsigned rotations;
  } rotate_check_t;

  shift_check_t  shift_checks       [$];
  rotate_check_t rotate_checks      [$];
  event          stop_point;
  int unsigned   diag_patterns;
  int unsigned   diag_passes;
  int unsigned   rotations_checked;
  int unsigned   views_checked;
  int unsigned   recirculated;
  event          launch_decided;
  event          launch_commit_seen;
  logic          error_at_launch;
  int unsigned   session_start;
  int unsigned   session_end;
  int unsigned   final_pulse;
  int unsigned   stop_cycle;
  logic          stopping;

  function automatic logic [LNL_CHAINS-1:0] lbist_mask();
    logic [LNL_CHAINS-1:0] mask;
    for (int c = 0; c < LNL_CHAINS; c++) begin
      mask[c] = cfg.static_mask[c] || (c >= int'(lbist_geometry.chain_count));
    end
    return mask;
  endfunction

  function automatic void set_enable_from(int unsigned from, logic value);
    for (int unsigned n = from; n < from + HORIZON; n++) exp_enable[n] = value;
  endfunction

  // Capture pulses of a descriptor after the launch pulse k; returns the last one
  function automatic int unsigned schedule_capture(lnl_desc_t desc, int unsigned k);
    lnl_unit_pkg::pulse_list_t pulses;
    int unsigned               first;
    pulses = lnl_unit_pkg::capture_pulses(desc);
    first  = (desc.mode == LNL_CAPTURE_LOS) ? k + 1 : k + hold + setup;
    foreach (pulses[i]) exp_pulse[first+i] |= pulses[i];
    exp_ending[first+pulses.size()-2] = 1'b1;
    return first + pulses.size() - 1;
  endfunction

  // Pattern state of the model, shared by the tick plan and the commit
  int unsigned lbist_issued;
  pattern_t    load;
  pattern_t    unload_pattern;
  logic        load_on;
  logic        unload_on;
  logic        unload_alone;
  int unsigned load_count;
  int unsigned unload_count;

  // Plan of the next tick from the state and the producers' heads
  pattern_t    next;
  logic        next_valid;
  logic        next_lbist;
  logic        ok;
  logic        do_load;
  logic        do_unload;
  logic        first_load;
  logic        launch_tick;

  function automatic void plan_tick();
    pattern_t loaded;
    next_lbist = (lbist_issued < lbist_count);
    next_valid = next_lbist || rec.valid;
    if (next_lbist) begin
      next.record              = '0;
      next.record.pattern      = 16'(lbist_issued);
      next.record.capture_code = cfg.lbist_capture_code;
      next.record.lbist        = 1'b1;
      next.record.geometry     = lbist_geometry;
      next.record.mask         = lbist_mask();
      next.lbist_final         = (lbist_issued + 1 == lbist_count);
      next.record.last         = lbist_only && next.lbist_final;
    end else begin
      next.record      = rec.record;
      next.lbist_final = 1'b0;
    end
    do_load    = 1'b0;
    do_unload  = 1'b0;
    ok         = 1'b0;
    first_load = 1'b0;
    if (unload_on && !load_on) begin
      if (unload_pattern.record.compare || unload_pattern.record.diagnose
          || unload_pattern.record.last || unload_alone) begin
        do_unload = 1'b1;
      end else if (next_valid && next.record.geometry.chain_length
                   != unload_pattern.record.geometry.chain_length) begin
        do_unload = 1'b1;
      end else if (next_valid) begin
        do_load    = 1'b1;
        do_unload  = 1'b1;
        first_load = 1'b1;
      end
    end else begin
      do_load    = 1'b1;
      do_unload  = unload_on;
      first_load = !load_on;
    end
    if (do_unload && !do_load) begin
      ok = !unload_pattern.record.compare || expect_q.valid;
    end else if (do_load) begin
      ok = slice.valid && (!first_load || next_valid);
    end
    loaded = first_load ? next : load;
    launch_tick = do_load && (first_load ? 0 : load_count) + 1 == loaded.record.geometry.chain_length
        && cfg.desc[loaded.record.capture_code].mode == LNL_CAPTURE_LOS;
  endfunction

  task automatic model_session();
    int unsigned  n;
    int unsigned  next_min;
    int unsigned  k;
    int unsigned  c;
    logic         committed;
    lnl_desc_t    desc;
    shift_check_t check;
    int unsigned  length;
    int unsigned  passes;
    int unsigned  pass;
    int unsigned  shift;

    // Start in cycle S: gates closed from S + 1, scan enable high at the
    // flops from S + 1 + Q
    n = session_start;
    for (int unsigned i = n + 1; i < n + HORIZON; i++) exp_pulse[i] = '0;
    set_enable_from(n + 1 + pipe, 1'b1);
    next_min     = n + 1 + pipe + setup;
    committed    = 1'b0;
    lbist_issued = 0;
    load_on      = 1'b0;
    unload_on    = 1'b0;
    unload_alone = 1'b0;
    load_count   = 0;
    unload_count = 0;
    stopping     = 1'b0;

    forever begin
      @(negedge clk);
      n = cycle_at($realtime);
      if (n > session_start + HORIZON / 2) begin
        fail("session did not end");
        session_end = n;
        return;
      end

      // Error stop: nothing after e + 1, scan enable low from max(e + 2, k + H)
      if (stop_cycle != 0 && n == stop_cycle + 1) begin
        apply_stop(n);
        return;
      end
      if (rst) begin
        return;
      end

      process_checks(n);

      // Launch commit in C = L - Q - 1 for the tick decided in C + Q - 1
      if (pipe > 0 && phase == 2'(1 - pipe) && n + pipe + 1 >= next_min && !session.stop) begin
        plan_tick();
        if (launch_tick && (!first_load || next_valid) && slice.fill_cycles < pipe) begin
          committed = 1'b1;
          commits++;
          set_enable_from(n + pipe + 1, 1'b0);
          ->launch_commit_seen;
        end
      end

      if (phase != LNL_PHASE_DECIDE || n + 2 < next_min) continue;

      // Which shift is due
      plan_tick();
      if (pipe == 1 && launch_tick && ok && !committed)
        fail("model: launch ready but not committed");
      if (launch_tick && pipe > 1 && !committed) ok = 1'b0;
      if (committed && !(launch_tick && ok)) fail("model: committed launch cannot shift");
      committed = 1'b0;

      if (!ok) begin
        exp_stall[n+1] = 1'b1;
        if (launch_tick) launch_stalls++;
        continue;
      end

      // The shift: pops at the end of this cycle, pulse in cycle n + 2
      exp_shift[n+1] = 1'b1;
      exp_pulse[n+2] = '1;
      check          = '{default: '0};
      check.cycle    = n + 1;
      check.scan_in  = do_load ? slice.data : '0;
      if (do_load) begin
        exp_take[n] = 1'b1;
        if (first_load) begin
          load = next;
          load_on = 1'b1;
          load_count = 0;
          exp_tp_load[n] = 1'b1;
          exp_tp_word[n] = {
            next_lbist, next.record.pattern, next_lbist ? 3'd0 : next.record.tp_entry
          };
          if (next_lbist) begin
            lbist_issued++;
          end else begin
            exp_rec_pop[n] = 1'b1;
          end
          if (do_unload) overlaps++;
        end
        load_count++;
      end
      if (do_unload) begin
        length           = unload_pattern.record.geometry.chain_length;
        passes           = unload_passes(unload_pattern.record);
        pass             = unload_count / length;
        shift            = unload_count % length;
        exp_sample[n+1]  = 1'b1;
        check.sample     = 1'b1;
        check.mask       = unload_pattern.record.mask;
        check.compare    = unload_pattern.record.compare;
        check.pattern    = unload_pattern.record.pattern;
        check.slice      = shift;
        check.diagnose   = unload_pattern.record.diagnose;
        check.pass       = pass;
        check.last_shift = (unload_count + 1 == passes * length);
        check.lbist_end  = check.last_shift && unload_pattern.lbist_final;
        // A pass of a chain with the wrong polarity sees its capture
        // complemented once per rotation before it
        check.view       = u_chains.view(shift);
        if (pass % 2 == 1) check.view ^= u_chains.parity() ^ cfg.chain_polarity;
        // Every pass but the last recirculates scan_out as it stands now
        if (pass + 1 < passes) begin
          check.scan_in     = u_chains.scan_out ^ cfg.chain_polarity;
          check.recirculate = 1'b1;
          recirculated++;
          if (shift + 1 == length) rotate_checks.push_back('{cycle: n + 3, rotations: pass + 1});
        end
        if (unload_pattern.record.diagnose && shift + 1 == length) diag_passes++;
        if (unload_pattern.record.diagnose && int'(pass) == stop_pass && shift == stop_shift) begin
          ->stop_point;
        end
        check.final_shift = check.last_shift && unload_pattern.record.last;
        if (unload_pattern.record.compare) begin
          exp_exp_pop[n]    = 1'b1;
          check.expect_word = expect_q.word;
        end
        if (!do_load) unload_alone = 1'b1;
        unload_count++;
      end
      shift_checks.push_back(check);

      if (do_unload && unload_count == passes * length) begin
        unload_on    = 1'b0;
        unload_alone = 1'b0;
        patterns_done++;
        if (unload_pattern.record.diagnose) diag_patterns++;
        if (!do_load) alone_unloads++;
        if (do_load && load_count != load.record.geometry.chain_length) begin
          fail("model: overlap with unequal lengths");
        end
        // Flush end: scan enable low from k + H, domain clocks follow clk from k + H + 1
        if (unload_pattern.record.last) begin
          exp_tp_flush[n] = 1'b1;
          k               = n + 2;
          final_pulse     = k;
          set_enable_from(k + hold, 1'b0);
          session_end = k + hold + 1;
          for (int unsigned i = session_end; i < session_end + HORIZON; i++) exp_pulse[i] = '1;
          if (restart_early) begin
            // The next start overwrites the expectations from its S + 1 on
            while (n < k) begin
              @(negedge clk);
              n = cycle_at($realtime);
              process_checks(n);
            end
            return;
          end
          wait_for_end();
          return;
        end
      end

      if (do_load && load_count == load.record.geometry.chain_length) begin
        ->launch_decided;
        k    = n + 2;
        desc = cfg.desc[load.record.capture_code];
        c    = schedule_capture(desc, k);
        // The chains take the pattern's length before its last load pulse
        u_chains.set_length(load.record.geometry.chain_length);
        if (desc.mode == LNL_CAPTURE_LOS) begin
          set_enable_from(k, 1'b0);
          los_launches++;
        end else begin
          set_enable_from(k + hold, 1'b0);
          loc_captures++;
        end
        set_enable_from(c + hold, 1'b1);
        next_min       = c + hold + setup;
        unload_pattern = load;
        unload_on      = 1'b1;
        unload_count   = 0;
        load_on        = 1'b0;
      end
    end
  endtask

  // Checks of shifts decided earlier
  task automatic process_checks(int unsigned n);
    shift_check_t check;
    while (shift_checks.size() > 0 && shift_checks[0].cycle == n) begin
      check = shift_checks.pop_front();
      if (scan_in !== check.scan_in) begin
        fail(
            check.recirculate ? "scan_in differs from the recirculated scan_out" :
             "scan_in differs from the taken slice or zero");
      end
      if (check.sample) begin
        samples_checked++;
        views_checked++;
        if (scan_out !== check.view) begin
          fail($sformatf(
               "scan_out of pattern %0d pass %0d shift %0d differs from its capture",
               check.pattern,
               check.pass,
               check.slice
               ));
        end
        if (unload.diagnose !== check.diagnose) fail("unload diagnose flag");
        if (unload.pass !== LNL_PASS_W'(check.pass)) begin
          fail($sformatf("unload pass %0d, expected %0d", unload.pass, check.pass));
        end
        if (unload.mask !== check.mask) fail("unload mask");
        if (unload.compare !== check.compare) fail("unload compare flag");
        if (check.compare && unload.expect_word !== check.expect_word) fail("expect word");
        if (unload.pattern !== check.pattern) begin
          fail($sformatf("unload pattern %0d, expected %0d", unload.pattern, check.pattern));
        end
        if (unload.slice !== LNL_SLICE_IDX_W'(check.slice)) begin
          fail($sformatf("unload shift %0d, expected %0d", unload.slice, check.slice));
        end
        if (unload.last_shift !== check.last_shift) fail("last_shift");
        if (unload.lbist_end !== check.lbist_end) fail("lbist_end");
        if (unload.final_shift !== check.final_shift) fail("final_shift");
      end
    end
    while (rotate_checks.size() > 0 && rotate_checks[0].cycle == n) begin
      logic [LNL_CHAINS-1:0] error;
      error = u_chains.rotation_error(rotate_checks[0].rotations, cfg.chain_polarity);
      if (error != '0) begin
        fail($sformatf(
             "chains %h do not hold their capture after %0d rotations",
             error,
             rotate_checks[0].rotations
             ));
      end
      rotations_checked++;
      void'(rotate_checks.pop_front());
    end
  endtask

  // Passes of an unload: G = ceil(chain_count / 16) for a diagnosis pattern
  function automatic int unsigned unload_passes(lnl_record_t record);
    return record.diagnose ? (int'(record.geometry.chain_count) + 15) / 16 : 1;
  endfunction

  task automatic wait_for_end();
    int unsigned n;
    n = cycle_at($realtime);
    while (n < session_end + 4) begin
      @(negedge clk);
      n = cycle_at($realtime);
      // The session is over from the final compare in cycle k + 2
      if (stop_cycle != 0 && n == stop_cycle + 1 && stop_cycle < final_pulse + 2) begin
        apply_stop(n);
        return;
      end
      process_checks(n);
    end
  endtask

  task automatic apply_stop(int unsigned n);
    int unsigned last_pulse;
    int unsigned a;
    int unsigned m;
    stopping = 1'b1;
    for (int unsigned i = n + 1; i < n + 200; i++) begin
      exp_pulse[i]   = '0;
      exp_take[i]    = 1'b0;
      exp_rec_pop[i] = 1'b0;
      exp_exp_pop[i] = 1'b0;
      exp_sample[i]  = 1'b0;
      exp_shift[i]   = 1'b0;
      exp_tp_load[i] = 1'b0;
      exp_tp_flush[i] = 1'b0;
    end
    exp_sample[n] = 1'b0;
    exp_shift[n]  = 1'b0;
    for (int unsigned i = n + 1; i < n + HORIZON; i++) exp_ending[i] = 1'b0;
    last_pulse = 0;
    for (int unsigned i = session_start + 1; i <= n; i++) begin
      if (exp_pulse[i] != '0) last_pulse = i;
    end
    // The flops see the port of e + 1 in e + 1 + Q. A port still high then
    // falls at the hold counted at the flops, and one already low stays low,
    // its last fall reaching the flops Q cycles after the port.
    a = 0;
    if (exp_enable[n+pipe]) begin
      a = n + 1 + pipe;
      if (last_pulse != 0 && last_pulse + hold > a) a = last_pulse + hold;
      for (int unsigned i = n + 1 + pipe; i < a; i++) exp_enable[i] = 1'b1;
    end else begin
      for (int unsigned i = session_start + 1; i <= n + pipe; i++) begin
        if (exp_enable[i-1] && !exp_enable[i]) a = i;
      end
    end
    set_enable_from(a > n + 1 + pipe ? a : n + 1 + pipe, 1'b0);
    m = n + 1;
    if (a > m) m = a;
    if (last_pulse != 0 && last_pulse + hold > m) m = last_pulse + hold;
    session_end = m + 1;
    for (int unsigned i = session_end; i < session_end + HORIZON; i++) exp_pulse[i] = '1;
    while (shift_checks.size() > 0 && shift_checks[$].cycle >= n) void'(shift_checks.pop_back());
    while (rotate_checks.size() > 0 && rotate_checks[$].cycle >= n) void'(rotate_checks.pop_back());
  endtask

  // Compare every cycle of a range
  task automatic compare_range(int unsigned first, int unsigned last);
    for (int unsigned n = first; n <= last; n++) begin
      if (u_monitor.observed[n] !== exp_pulse[n]) begin
        fail($sformatf(
             "cycle %0d: domain pulses %b, expected %b", n, u_monitor.observed[n], exp_pulse[n]));
      end
      if (obs_enable[n] !== exp_enable[n]) begin
        fail($sformatf("cycle %0d: scan_enable %b, expected %b", n, obs_enable[n], exp_enable[n]));
      end
      if (obs_take[n] !== exp_take[n]) fail($sformatf("cycle %0d: slice take %b", n, obs_take[n]));
      if (obs_rec_pop[n] !== exp_rec_pop[n]) begin
        fail($sformatf("cycle %0d: record pop %b", n, obs_rec_pop[n]));
      end
      if (obs_exp_pop[n] !== exp_exp_pop[n]) begin
        fail($sformatf("cycle %0d: expect pop %b", n, obs_exp_pop[n]));
      end
      if (obs_sample[n] !== exp_sample[n]) begin
        fail($sformatf("cycle %0d: unload sample %b", n, obs_sample[n]));
      end
      if (obs_shift[n] !== exp_shift[n]) begin
        fail($sformatf("cycle %0d: shift tick %b", n, obs_shift[n]));
      end
      if (obs_stall[n] !== exp_stall[n]) begin
        fail($sformatf("cycle %0d: stall tick %b", n, obs_stall[n]));
      end
      if (obs_tp_load[n] !== exp_tp_load[n]) begin
        fail($sformatf("cycle %0d: first-load strobe %b", n, obs_tp_load[n]));
      end
      if (exp_tp_load[n] && obs_tp_word[n] !== exp_tp_word[n]) begin
        fail($sformatf(
             "cycle %0d: first load of lbist %b pattern %0d entry %0d, expected %h",
             n,
             obs_tp_word[n][19],
             obs_tp_word[n][18:3],
             obs_tp_word[n][2:0],
             exp_tp_word[n]
             ));
      end
      if (obs_tp_flush[n] !== exp_tp_flush[n]) begin
        fail($sformatf("cycle %0d: flush strobe %b", n, obs_tp_flush[n]));
      end
      if (exp_tp_load[n]) tp_loads++;
      if (exp_tp_load[n] && exp_tp_word[n][19]) tp_lbist_loads++;
      if (exp_tp_flush[n]) tp_flushes++;
      if (exp_shift[n]) shifts_total++;
      if (exp_stall[n]) stalls_total++;
    end
  endtask

  // LOS launch-to-capture spacing and scan enable, measured on the ports alone
  int unsigned los_checked;

  task automatic check_los_spacing(int unsigned first, int unsigned last);
    for (int unsigned n = first + 1; n < last; n++) begin
      // A launch is a shift pulse in all domains with scan enable falling at its edge
      if (u_monitor.observed[n] == '1 && obs_enable[n-1] && !obs_enable[n] && n > session_start + 1
          && (stop_cycle == 0 || n <= stop_cycle)) begin
        if (u_monitor.observed[n+1] == '0)
          fail($sformatf("LOS launch in cycle %0d without a capture next", n));
        los_checked++;
      end
    end
  endtask

  // Scenario setup
  function automatic lnl_desc_t random_desc(int mode);
    lnl_desc_t desc;
    desc.mode      = lnl_capture_mode_e'(mode < 0 ? $urandom_range(1, 0) : mode);
    desc.domain_en = 4'($urandom_range(15, 1));
    desc.pulses_m1 = 8'($urandom);
    desc.order     = lnl_unit_pkg::random_order();
    desc.gap       = 4'($urandom);
    return desc;
  endfunction

  // Test-point entries come from a generator of their own, so the other draws
  // of a seed stay as they were. Verilator's $random(seed) takes from the
  // common stream, hence the small congruential generator.
  logic [31:0] entry_state = 32'd1;

  function automatic void add_stream_pattern(int unsigned index, int unsigned length, logic compare,
                                             logic last);
    record_item_t item;
    item.record                       = '0;
    item.record.pattern               = 16'(lbist_count + index);
    item.record.seq                   = 8'(index);
    item.record.capture_code          = 4'($urandom);
    item.record.compare               = compare;
    item.record.diagnose              = diag_all;
    item.record.last                  = last;
    item.record.geometry.chain_count  = 9'($urandom_range(256, 1));
    item.record.geometry.chain_length = 11'(length);
    for (int w = 0; w < LNL_CHAINS / 32; w++) item.record.mask[32*w+:32] = $urandom;
    entry_state          = entry_state * 32'd1103515245 + 32'd12345;
    item.record.tp_entry = entry_state[18:16];
    item.ready           = 0;
    stream_records.push_back(item);
  endfunction

  function automatic void add_diagnosis_pattern(int unsigned index, int unsigned length,
                                                int unsigned chains, logic compare, logic last);
    add_stream_pattern(index, length, compare, last);
    stream_records[$].record.diagnose             = 1'b1;
    stream_records[$].record.geometry.chain_count = 9'(chains);
  endfunction

  // Inverting links over a length, and CHAIN_POLARITY from their parity with
  // the chosen chains written wrong
  function automatic void set_links(int unsigned length);
    u_chains.randomize_links(length, $urandom);
    u_chains.set_length(length);
    cfg.chain_polarity = u_chains.parity() ^ polarity_error;
  endfunction

  task automatic configure(string name, int mode);
    int unsigned count;
    int unsigned length;
    setup              = 4;
    hold               = 4;
    lbist_count        = 0;
    lbist_only         = 1'b0;
    slice_delay_max    = 0;
    record_delay_max   = 0;
    expect_delay_min   = 0;
    expect_delay_max   = 0;
    error_after        = -1;
    error_at_launch    = 1'b0;
    reset_after        = -1;
    stop_pass          = -1;
    stop_shift         = 0;
    lbist_geometry     = '{chain_count: 9'd256, chain_length: 11'd8};
    cfg.chain_polarity = '0;
    u_chains.clear_links();
    for (int i = 0; i < LNL_DESCRIPTORS; i++) cfg.desc[i] = random_desc(mode);
    for (int w = 0; w < LNL_CHAINS / 32; w++) cfg.static_mask[32*w+:32] = $urandom;
    cfg.lbist_capture_code = 4'($urandom);
    stream_records.delete();
    count  = 6;
    length = 8;
    case (name)
      "stalls": begin
        slice_delay_max  = 12;
        record_delay_max = 40;
        for (int i = 0; i < 8; i++) add_stream_pattern(i, 6, 1'b0, i == 7);
      end
      "first_load_overlap": begin
        for (int i = 0; i < 5; i++) add_stream_pattern(i, 5, 1'b0, i == 4);
      end
      "compare_unload": begin
        expect_delay_min = 6;
        expect_delay_max = 10;
        slice_delay_max  = 3;
        for (int i = 0; i < 6; i++) add_stream_pattern(i, 12, i % 2 == 1, i == 5);
      end
      "compare_full_length": begin
        expect_delay_min = 7;
        expect_delay_max = 9;
        add_stream_pattern(0, 1024, 1'b1, 1'b0);
        add_stream_pattern(1, 1024, 1'b1, 1'b1);
      end
      "chain_lengths": begin
        slice_delay_max = 4;
        add_stream_pattern(0, 1, 1'b0, 1'b0);
        add_stream_pattern(1, 1, 1'b0, 1'b0);
        add_stream_pattern(2, 7, 1'b0, 1'b0);
        add_stream_pattern(3, 3, 1'b0, 1'b0);
        add_stream_pattern(4, 3, 1'b1, 1'b0);
        add_stream_pattern(5, 16, 1'b0, 1'b0);
        add_stream_pattern(6, 2, 1'b0, 1'b0);
        add_stream_pattern(7, 2, 1'b0, 1'b1);
      end
      "flush_single": begin
        add_stream_pattern(0, 9, 1'b0, 1'b1);
      end
      "setup_hold": begin
        setup = 64;
        hold  = 64;
        for (int i = 0; i < 4; i++) add_stream_pattern(i, 6, 1'b0, i == 3);
      end
      "setup_hold_mixed": begin
        setup = $urandom_range(64, 4);
        hold = $urandom_range(64, 4);
        slice_delay_max = 6;
        for (int i = 0; i < 5; i++) add_stream_pattern(i, 6, i == 2, i == 4);
      end
      "los": begin
        setup = mode == 1 ? 4 : 64;
        hold = mode == 1 ? 4 : 64;
        slice_delay_max = 5;
        for (int i = 0; i < 6; i++) add_stream_pattern(i, i < 3 ? 5 : 4 + i % 2, 1'b0, i == 5);
      end
      "lbist_then_stream": begin
        lbist_count     = 3;
        lbist_geometry  = '{chain_count: 9'd100, chain_length: 11'd6};
        slice_delay_max = 2;
        add_stream_pattern(0, 6, 1'b0, 1'b0);
        add_stream_pattern(1, 9, 1'b1, 1'b0);
        add_stream_pattern(2, 9, 1'b0, 1'b1);
      end
      "lbist_length_change": begin
        lbist_count    = 2;
        lbist_geometry = '{chain_count: 9'd1, chain_length: 11'd3};
        add_stream_pattern(0, 5, 1'b0, 1'b1);
      end
      "lbist_only": begin
        lbist_only = 1'b1;
        lbist_count = $urandom_range(4, 1);
        lbist_geometry = '{
            chain_count: 9'($urandom_range(256, 1)),
            chain_length: 11'($urandom_range(9, 1))
        };
        setup = $urandom_range(1, 0) ? 4 : $urandom_range(64, 4);
        hold = $urandom_range(1, 0) ? 4 : $urandom_range(64, 4);
        slice_delay_max = $urandom_range(6, 0);
        // Stream records left in the queue must never be popped
        if ($urandom_range(1, 0) == 1) add_stream_pattern(0, 4, 1'b0, 1'b1);
      end
      "early_stop": begin
        // An error from S until a few cycles after the start's rise reaches
        // the flops, so with Q > 0 the rise may still be in the stages, and
        // in one session of four a later one
        slice_delay_max = 2;
        for (int i = 0; i < 3; i++) add_stream_pattern(i, 4, 1'b0, i == 2);
        error_after = $urandom_range(3, 0) == 0 ? $urandom_range(pipe + 60, pipe + 5) :
            $urandom_range(pipe + 4, 0);
        hold = $urandom_range(1, 0) ? 4 : $urandom_range(12, 4);
      end
      "error_stop": begin
        slice_delay_max = 6;
        for (int i = 0; i < 6; i++) add_stream_pattern(i, 6, i == 3, i == 5);
        error_after = $urandom_range(400, 2);
        setup       = $urandom_range(1, 0) ? 4 : $urandom_range(64, 4);
        hold        = $urandom_range(1, 0) ? 4 : $urandom_range(64, 4);
      end
      "restart_in_hold": begin
        // A long hold, mostly, and new timing written while it runs
        setup = $urandom_range(12, 4);
        hold = $urandom_range(1, 0) ? 64 : $urandom_range(64, 4);
        lbist_count = $urandom_range(1, 0);
        lbist_geometry = '{chain_count: 9'd77, chain_length: 11'd5};
        slice_delay_max = $urandom_range(3, 0);
        for (int i = 0; i < 3; i++) add_stream_pattern(i, 5, i == 1, i == 2);
      end
      "reset_mid_pattern": begin
        slice_delay_max = 3;
        for (int i = 0; i < 6; i++) add_stream_pattern(i, 10, 1'b0, i == 5);
        reset_after = $urandom_range(300, 20);
      end
      "error_at_launch": begin
        hold            = 64;
        error_at_launch = 1'b1;
        for (int i = 0; i < 4; i++) add_stream_pattern(i, 4, 1'b0, i == 3);
      end
      "launch_ready": begin
        // LOS patterns of four slices, all ready at once but the launch slice
        for (int i = 0; i < LNL_DESCRIPTORS; i++) cfg.desc[i].mode = LNL_CAPTURE_LOS;
        for (int i = 0; i < 6; i++) add_stream_pattern(i, 4, 1'b0, i == 5);
      end
      "stop_near_launch": begin
        // LOS patterns, a stop from L - Q - 1 to L + 1 of one launch
        for (int i = 0; i < LNL_DESCRIPTORS; i++) cfg.desc[i].mode = LNL_CAPTURE_LOS;
        setup = $urandom_range(1, 0) ? 4 : $urandom_range(12, 4);
        hold  = $urandom_range(1, 0) ? 4 : $urandom_range(64, 4);
        for (int i = 0; i < 4; i++) add_stream_pattern(i, 4, 1'b0, i == 3);
      end
      "random": begin
        int unsigned lengths[3];
        setup = $urandom_range(1, 0) ? 4 : $urandom_range(64, 4);
        hold = $urandom_range(1, 0) ? 4 : $urandom_range(64, 4);
        lbist_count = $urandom_range(3, 0);
        lbist_geometry = '{
            chain_count: 9'($urandom_range(256, 1)),
            chain_length: 11'($urandom_range(9, 1))
        };
        slice_delay_max = $urandom_range(12, 0);
        record_delay_max = $urandom_range(40, 0);
        expect_delay_min = $urandom_range(4, 0);
        expect_delay_max = expect_delay_min + $urandom_range(8, 0);
        lengths = '{lbist_geometry.chain_length, $urandom_range(9, 1), $urandom_range(9, 1)};
        count = $urandom_range(8, 1);
        for (int i = 0; i < count; i++) begin
          add_stream_pattern(i, lengths[$urandom_range(2, 0)], $urandom_range(3, 0) == 0,
                             i == count - 1);
        end
        if ($urandom_range(3, 0) == 0) error_after = $urandom_range(600, 2);
      end
      "diagnose": begin
        // Diagnosis patterns between ordinary ones of the same length, which
        // would otherwise overlap, with inverting links in every chain
        int unsigned compare;
        int unsigned last_diagnosed;
        int unsigned wrong;
        if (!$value$plusargs("compare=%d", compare)) compare = 0;
        if (!$value$plusargs("diag_last=%d", last_diagnosed)) last_diagnosed = 0;
        if (!$value$plusargs("wrong=%d", wrong)) wrong = 0;
        void'($value$plusargs("expect_min=%d", expect_delay_min));
        void'($value$plusargs("expect_max=%d", expect_delay_max));
        void'($value$plusargs("lbist=%d", lbist_count));
        if (expect_delay_max < expect_delay_min) expect_delay_max = expect_delay_min;
        slice_delay_max = 3;
        lbist_geometry  = '{chain_count: 9'd256, chain_length: 11'(diag_length)};
        polarity_error  = wrong != 0 ? lnl_unit_pkg::random_chains() : '0;
        set_links(diag_length);
        add_stream_pattern(0, diag_length, 1'b0, 1'b0);
        add_diagnosis_pattern(1, diag_length, diag_chains, compare != 0, 1'b0);
        add_stream_pattern(2, diag_length, 1'b0, 1'b0);
        add_diagnosis_pattern(3, diag_length, diag_chains, compare != 0, 1'b0);
        add_stream_pattern(4, diag_length, 1'b0, last_diagnosed == 0);
        if (last_diagnosed != 0) begin
          add_diagnosis_pattern(5, diag_length, diag_chains, compare != 0, 1'b1);
        end
      end
      "diagnose_stop": begin
        // A stop in mid-pass of the first diagnosis pattern
        int unsigned passes;
        slice_delay_max  = 2;
        expect_delay_max = $urandom_range(6, 0);
        polarity_error   = '0;
        set_links(diag_length);
        passes     = (diag_chains + 15) / 16;
        stop_pass  = $urandom_range(passes - 1, 0);
        stop_shift = $urandom_range(diag_length - 2, 0);
        if (pass_end_stop) stop_shift = diag_length - 1;
        add_stream_pattern(0, diag_length, 1'b0, 1'b0);
        add_diagnosis_pattern(1, diag_length, diag_chains, 1'b0, 1'b0);
        add_diagnosis_pattern(2, diag_length, diag_chains, 1'b1, 1'b0);
        add_stream_pattern(3, diag_length, 1'b0, 1'b1);
      end
      "random_diagnose": begin
        int unsigned lengths[3];
        setup = $urandom_range(1, 0) ? 4 : $urandom_range(64, 4);
        hold = $urandom_range(1, 0) ? 4 : $urandom_range(64, 4);
        lbist_count = $urandom_range(2, 0);
        lbist_geometry = '{
            chain_count: 9'($urandom_range(256, 1)),
            chain_length: 11'($urandom_range(9, 1))
        };
        slice_delay_max = $urandom_range(12, 0);
        record_delay_max = $urandom_range(40, 0);
        expect_delay_min = $urandom_range(4, 0);
        expect_delay_max = expect_delay_min + $urandom_range(8, 0);
        lengths = '{lbist_geometry.chain_length, $urandom_range(9, 1), $urandom_range(9, 1)};
        // The polarity fits one of the lengths, so the others read
        // complemented chains in odd passes
        polarity_error = '0;
        set_links(lengths[$urandom_range(2, 0)]);
        count = $urandom_range(6, 1);
        for (int i = 0; i < count; i++) begin
          if ($urandom_range(1, 0) == 1) begin
            add_diagnosis_pattern(i, lengths[$urandom_range(2, 0)], $urandom_range(256, 1),
                                  $urandom_range(1, 0) == 1, i == count - 1);
          end else begin
            add_stream_pattern(i, lengths[$urandom_range(2, 0)], $urandom_range(3, 0) == 0,
                               i == count - 1);
          end
        end
        if ($urandom_range(3, 0) == 0) error_after = $urandom_range(1500, 2);
      end
      default: begin
        $display("TEST FAILED: unknown scenario %s", name);
        $finish;
      end
    endcase
    void'($value$plusargs("setup=%d", setup));
    void'($value$plusargs("hold=%d", hold));
    cfg.se_setup           = LNL_SE_W'(setup);
    cfg.se_hold            = LNL_SE_W'(hold);
    cfg.se_pipe            = LNL_SE_PIPE_W'(pipe);
    session.lbist_patterns = 16'(lbist_count);
    session.lbist_only     = lbist_only;
    session.lbist_geometry = lbist_geometry;
  endtask

  // One session from a start in a phase-3 cycle. After an early end the
  // configuration changes no sooner than top-level done (k + 3), and the start
  // comes in the first phase-3 cycle from k + 4 on, plus a random delay.
  task automatic run_session(string name, int mode);
    int unsigned first;
    if (compare_from != 0) begin
      while (cycle_at($realtime) < final_pulse + 3) @(posedge clk);
      #1;
    end
    configure(name, mode);
    slice_queue.delete();
    record_queue.delete();
    expect_queue.delete();
    shift_checks.delete();
    rotate_checks.delete();
    slices_made = 0;
    producing   = 1'b1;
    stop_cycle  = 0;
    if (compare_from != 0) repeat ($urandom_range(restart_delay_max, 0)) @(posedge clk);
    do @(posedge clk); while (phase != LNL_PHASE_START - 1);
    @(posedge clk);
    #1;
    first         = cycle_at($realtime);
    session_start = first;
    session.start = 1'b1;
    @(posedge clk);
    #1;
    session.start = 1'b0;

    fork
      begin
        if (name == "stop_near_launch") begin
          // The commit in C = L - Q - 1 (the decision in L - 2 for Q = 0)
          // fixes L, and the error cycle is L + stop_offset
          int unsigned seen;
          int unsigned launch;
          repeat ($urandom_range(
              2, 0
          )) begin
            if (pipe == 0) @(launch_decided);
            else @(launch_commit_seen);
          end
          if (pipe == 0) @(launch_decided);
          else @(launch_commit_seen);
          seen   = cycle_at($realtime);
          launch = pipe == 0 ? seen + 2 : seen + pipe + 1;
          repeat (int'(launch) + stop_offset + 1 - int'(seen)) @(posedge clk);
          #1;
          stop_cycle   = cycle_at($realtime) - 1;
          session.stop = 1'b1;
        end else if (error_at_launch) begin
          // An error in the cycle that decides a launch cancels its pulse
          repeat ($urandom_range(2, 0)) @(launch_decided);
          @(launch_decided);
          @(posedge clk);
          #1;
          stop_cycle   = cycle_at($realtime) - 1;
          session.stop = 1'b1;
        end else if (stop_pass >= 0) begin
          // A stop from one to four cycles, or the set delay, after the
          // decision of the chosen diagnosis shift, so in mid-pass
          @(stop_point);
          repeat (stop_delay != 0 ? stop_delay : $urandom_range(4, 1)) @(posedge clk);
          #1;
          stop_cycle   = cycle_at($realtime) - 1;
          session.stop = 1'b1;
        end else if (error_after >= 0) begin
          repeat (error_after) @(posedge clk);
          #1;
          // An error in cycle e raises stop from cycle e + 1
          stop_cycle   = cycle_at($realtime) - 1;
          session.stop = 1'b1;
        end
      end
    join_none
    model_session();
    disable fork;
    if (stopping) begin
      while (cycle_at($realtime) < session_end + 4) @(negedge clk);
    end
    if ($value$plusargs("verbose=%d", verbose) && verbose != 0) begin
      $display("session %0d..%0d stop %0d setup %0d hold %0d lbist %0d", first, session_end,
               stop_cycle, setup, hold, lbist_count);
    end
    if (shift_checks.size() != 0) fail("shifts left unchecked at the session end");
    if (rotate_checks.size() != 0) fail("rotations left unchecked at the session end");
    if (compare_from == 0) compare_from = first;
    if (!restart_early) begin
      compare_range(compare_from, session_end + 3);
      check_los_spacing(compare_from, session_end);
      compare_from = 0;
    end
    @(posedge clk);
    #1;
    session.stop = 1'b0;
    producing    = 1'b0;
  endtask

  // Reset in the middle of a pattern. Producers keep data ready through the
  // reset and the first cycles after it, and nothing may be taken then.
  int unsigned reset_first;
  int unsigned reset_last;

  task automatic run_reset(int unsigned after);
    int unsigned reset_cycle;
    configure("reset_mid_pattern", -1);
    slice_queue.delete();
    record_queue.delete();
    expect_queue.delete();
    shift_checks.delete();
    rotate_checks.delete();
    slices_made = 0;
    producing   = 1'b1;
    stop_cycle  = 0;
    do @(posedge clk); while (phase != LNL_PHASE_START - 1);
    @(posedge clk);
    #1;
    reset_first   = cycle_at($realtime);
    session_start = reset_first;
    session.start = 1'b1;
    @(posedge clk);
    #1;
    session.start = 1'b0;
    fork
      model_session();
      begin
        repeat (after) @(posedge clk);
        #1;
      end
    join_any
    disable fork;
    reset_cycle = cycle_at($realtime);
    rst         = 1'b1;
    for (int unsigned n = reset_cycle + 1; n < reset_cycle + HORIZON; n++) begin
      exp_pulse[n]  = '1;
      exp_enable[n] = 1'b0;
      exp_ending[n] = 1'b0;
    end
    for (int unsigned n = reset_cycle; n < reset_cycle + 200; n++) begin
      exp_take[n]    = 1'b0;
      exp_rec_pop[n] = 1'b0;
      exp_exp_pop[n] = 1'b0;
      exp_tp_load[n] = 1'b0;
      exp_tp_flush[n] = 1'b0;
      if (n > reset_cycle) begin
        exp_sample[n] = 1'b0;
        exp_shift[n]  = 1'b0;
        exp_stall[n]  = 1'b0;
      end
    end
    repeat (3) @(posedge clk);
    #1;
    rst        = 1'b0;
    reset_last = cycle_at($realtime) + 2;
  endtask

  initial begin
    int mode;
    int repeats;
    shifts_total    = 0;
    stalls_total    = 0;
    samples_checked = 0;
    patterns_done   = 0;
    los_launches    = 0;
    loc_captures    = 0;
    overlaps        = 0;
    alone_unloads   = 0;
    los_checked     = 0;
    launch_stalls   = 0;
    commits         = 0;
    slices_made     = 0;
    tp_loads        = 0;
    tp_lbist_loads  = 0;
    tp_flushes      = 0;
    if (!$value$plusargs("pipe=%d", pipe)) pipe = 0;
    if (!$value$plusargs("pipe_cycle=%d", pipe_cycle)) pipe_cycle = 0;
    if (!$value$plusargs("ready_offset=%d", ready_offset)) ready_offset = -1;
    if (!$value$plusargs("ready_lead=%d", ready_lead)) ready_lead = 1;
    if (!$value$plusargs("stop_offset=%d", stop_offset)) stop_offset = 0;
    if (!$value$plusargs("chains=%d", diag_chains)) diag_chains = 200;
    if (!$value$plusargs("length=%d", diag_length)) diag_length = 7;
    if (!$value$plusargs("diagnose_all=%d", diag_all)) diag_all = 1'b0;
    if (!$value$plusargs("pass_end_stop=%d", pass_end_stop)) pass_end_stop = 1'b0;
    if (!$value$plusargs("stop_delay=%d", stop_delay)) stop_delay = 0;
    polarity_error         = '0;
    diag_patterns          = 0;
    diag_passes            = 0;
    rotations_checked      = 0;
    views_checked          = 0;
    recirculated           = 0;
    restart_early          = 1'b0;
    restart_delay_max      = 0;
    compare_from           = 0;
    producing              = 1'b0;
    rst                    = 1'b1;
    cfg                    = '0;
    session.start          = 1'b0;
    session.stop           = 1'b0;
    // The sequencer acts on the stop alone
    session.halt           = 1'b0;
    session.armed          = 1'b0;
    session.running        = 1'b0;
    session.lbist_active   = 1'b0;
    session.lbist_patterns = '0;
    session.lbist_only     = 1'b0;
    session.lbist_geometry = '0;
    for (int n = 0; n < MAX_CYCLES; n++) begin
      exp_pulse[n]   = '1;
      exp_enable[n]  = 1'b0;
      exp_take[n]    = 1'b0;
      exp_rec_pop[n] = 1'b0;
      exp_exp_pop[n] = 1'b0;
      exp_sample[n]  = 1'b0;
      exp_shift[n]   = 1'b0;
      exp_stall[n]   = 1'b0;
      exp_ending[n]  = 1'b0;
      exp_tp_load[n] = 1'b0;
      exp_tp_word[n] = '0;
      exp_tp_flush[n] = 1'b0;
    end
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "stalls";
    if (!$value$plusargs("mode=%d", mode)) mode = -1;
    if (!$value$plusargs("repeats=%d", repeats)) repeats = 1;

    fork
      begin
        #(PERIOD * real'(MAX_CYCLES - HORIZON));
        fail("simulation ran out of cycles");
        $finish;
      end
    join_none

    repeat (4) @(posedge clk);
    #1;
    rst = 1'b0;
    // An access in the first cycle after reset: producers already hold data
    producing = 1'b1;
    repeat (6) @(posedge clk);
    producing = 1'b0;

    for (int r = 0; r < repeats; r++) begin
      // Q changes between sessions: 4, then 0, then 2
      if (pipe_cycle != 0) pipe = (r % 3 == 0) ? 4 : (r % 3 == 1) ? 0 : 2;
      if (scenario == "reset_mid_pattern") begin
        run_reset($urandom_range(300, 20));
        run_session("stalls", -1);
        compare_range(reset_first, reset_last);
        if (obs_take[reset_last-2] || obs_take[reset_last-1] || obs_take[reset_last]) begin
          fail("slice taken right after reset");
        end
      end else if (scenario == "restart_in_hold") begin
        restart_early     = r + 1 < repeats;
        restart_delay_max = 80;
        run_session(scenario, mode);
      end else begin
        run_session(scenario, mode);
      end
    end
    compare_range(1, 9);

    $display("scenario %s: shifts %0d stalls %0d samples %0d patterns %0d loc %0d los %0d",
             scenario, shifts_total, stalls_total, samples_checked, patterns_done, loc_captures,
             los_launches);
    $display("overlaps %0d alone %0d los_checked %0d", overlaps, alone_unloads, los_checked);
    $display("pipe %0d launch_stalls %0d commits %0d", pipe, launch_stalls, commits);
    $display("diagnose %0d passes %0d rotations %0d views %0d recirculated %0d", diag_patterns,
             diag_passes, rotations_checked, views_checked, recirculated);
    $display("tp_loads %0d tp_lbist_loads %0d tp_flushes %0d", tp_loads, tp_lbist_loads,
             tp_flushes);
    if (shifts_total == 0) fail("no shift seen");
    lnl_unit_pkg::verdict();
    $finish;
  end

endmodule
