// Scan sequencer. It decides each tick in its phase-0 cycle whether to shift,
// taking a slice, record or expect word at the end of that cycle, and asks the
// capture clock controller for the shift pulse in phase 2. Patterns load alone,
// overlap the next load with the previous unload, or unload alone with zero
// fill, and scan enable is timed from the last pulse (hold) and from its own
// last change or the start (setup) with two saturating age counters. With Q
// flop stages between scan_enable and the scan flops, every edge leaves Q
// cycles early, an LOS launch is committed Q + 1 cycles ahead from the
// assembler's fill forecast, and the session end follows a copy of the stages.
// A diagnosis pattern unloads alone in one pass of chain_length shifts per
// group of 16 chains, and every pass but the last feeds scan_out back into
// scan_in through the chain polarity, so each pass starts from the capture.
module lnl_scan_sequencer
  import lnl_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst,
           lnl_session_if.unit                       session,
    // Only scan-enable timing, descriptors, LBIST fields and the chain polarity
    // are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  lnl_cfg_t                                 cfg,
    /* verilator lint_on UNUSEDSIGNAL */
           lnl_slice_if.consumer                     slice,
           lnl_record_if.consumer                    rec,
           lnl_expect_if.consumer                    expect_q,
           lnl_capture_if.sequencer                  cap,
           lnl_unload_if.sequencer                   unload,
           lnl_tp_if.sequencer                       tp,
    input  logic                    [LNL_CHAINS-1:0] scan_out,
    output logic                    [LNL_CHAINS-1:0] scan_in,
    output logic                                     scan_enable,
    output logic                                     shift_tick,
    output logic                                     stall_tick
);

  localparam int unsigned AGE_W = LNL_SE_W;
  localparam int unsigned EDGE_W = AGE_W + 1;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam int unsigned LEN_W = LNL_CHAIN_LEN_W;
  localparam int unsigned GROUP_SHIFT = $clog2(LNL_OUTPUTS);

  typedef enum logic [3:0] {
    SEQ_IDLE       = 4'd0,
    SEQ_SHIFT      = 4'd1,
    SEQ_LOS_LAUNCH = 4'd2,
    SEQ_LOC_HOLD   = 4'd3,
    SEQ_LOC_SETUP  = 4'd4,
    SEQ_CAPTURE    = 4'd5,
    SEQ_RISE       = 4'd6,
    SEQ_END_HOLD   = 4'd7,
    SEQ_STOP       = 4'd8
  } seq_state_e;

  seq_state_e                           state;
  seq_state_e                           state_next;
  logic                                 enable_next;
  logic                                 gated_next;
  logic                                 gated_q;
  logic        [             AGE_W-1:0] enable_age;
  logic        [             AGE_W-1:0] pulse_age;
  logic        [             AGE_W-1:0] setup_cycles;
  logic        [             AGE_W-1:0] hold_cycles;
  logic                                 shift_q;
  logic                                 burst_start_q;
  lnl_desc_t                            desc_q;

  // Scan-enable pipeline
  logic        [     LNL_SE_PIPE_W-1:0] pipe_q;
  logic        [     LNL_SE_PIPE_MAX:1] se_copy;
  logic        [     LNL_SE_PIPE_MAX:0] se_stage;
  logic        [             AGE_W-1:0] setup_port;
  logic        [             AGE_W-1:0] hold_port;
  logic        [            EDGE_W-1:0] stop_age;
  logic        [            EDGE_W-1:0] edge_age;
  logic                                 rise_early;

  // Launch commit
  logic        [       LNL_PHASE_W-1:0] commit_phase;
  logic                                 launch_tick;
  logic                                 commit_setup;
  logic                                 commit_armed;
  logic                                 launch_commit;
  logic                                 launch_committed;
  logic                                 launch_held;

  // Pattern context
  logic        [                  15:0] lbist_index;
  logic                                 lbist_final;
  logic        [        LNL_CHAINS-1:0] lbist_mask;
  lnl_record_t                          lbist_record;
  logic                                 load_started;
  lnl_record_t                          load_record;
  logic        [             LEN_W-1:0] load_count;
  logic                                 load_lbist_end;
  logic                                 unload_valid;
  // Sequence number and capture code are not needed once a pattern unloads
  /* verilator lint_off UNUSEDSIGNAL */
  lnl_record_t                          unload_record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [             LEN_W-1:0] unload_count;
  logic        [        LNL_PASS_W-1:0] unload_pass;
  logic                                 unload_lbist_end;
  logic                                 unload_alone;

  // Tick decision
  logic                                 decide;
  logic                                 timing_ok;
  logic                                 next_lbist;
  logic                                 next_valid;
  lnl_record_t                          next_record;
  logic        [             LEN_W-1:0] load_length;
  logic        [LNL_CAPTURE_CODE_W-1:0] load_code;
  logic        [             LEN_W-1:0] unload_length;
  logic        [        LNL_PASS_W-1:0] last_pass;
  logic                                 pass_end;
  logic                                 unload_last;
  logic                                 recirculate;
  logic                                 load_last;
  logic                                 do_load;
  logic                                 do_unload;
  logic                                 ready;
  logic                                 shift_now;
  logic                                 stall_now;
  logic                                 hold_done;
  logic                                 capture_los;

  // Registered strobes
  logic                                 sample_q;
  logic                                 shift_tick_q;
  logic                                 stall_tick_q;

  // LBIST records
  always_ff @(posedge clk) begin
    if (rst) begin
      lbist_mask <= '0;
    end else begin
      for (int c = 0; c < LNL_CHAINS; c++) begin
        lbist_mask[c] <= cfg.static_mask[c]
            || (LNL_CHAIN_COUNT_W'(c) >= session.lbist_geometry.chain_count);
      end
    end
  end

  // In an LBIST-only session the last LBIST pattern is also the flush
  assign lbist_final = (lbist_index + 1'b1 == session.lbist_patterns);

  always_comb begin
    lbist_record              = '0;
    lbist_record.pattern      = lbist_index;
    lbist_record.capture_code = cfg.lbist_capture_code;
    lbist_record.last         = session.lbist_only && lbist_final;
    lbist_record.lbist        = 1'b1;
    lbist_record.geometry     = session.lbist_geometry;
    lbist_record.mask         = lbist_mask;
  end

  assign next_lbist = (lbist_index != session.lbist_patterns);
  assign next_valid = next_lbist || rec.valid;
  assign next_record = next_lbist ? lbist_record : rec.record;
  assign load_length = load_started ? load_record.geometry.chain_length
      : next_record.geometry.chain_length;
  assign load_code = load_started ? load_record.capture_code : next_record.capture_code;

  // Scan-enable timing, taken at the start. SE_TIMING unlocks at done while
  // the final hold may still run, so a later write must not reach that hold.
  always_ff @(posedge clk) begin
    if (rst) begin
      setup_cycles <= AGE_W'(LNL_SE_MIN);
      hold_cycles  <= AGE_W'(LNL_SE_MIN);
      pipe_q       <= '0;
    end else if (session.start) begin
      setup_cycles <= cfg.se_setup;
      hold_cycles  <= cfg.se_hold;
      pipe_q       <= cfg.se_pipe;
    end
  end

  // Limits at the port, which changes Q cycles ahead of the flops
  assign setup_port = setup_cycles + AGE_W'(pipe_q);
  assign hold_port  = hold_cycles - AGE_W'(pipe_q);

  // Copy of the stages
  always_ff @(posedge clk) begin
    if (rst) begin
      se_copy <= '0;
    end else begin
      se_copy <= {se_copy[LNL_SE_PIPE_MAX-1:1], scan_enable};
    end
  end

  assign se_stage = {se_copy, scan_enable};

  // Scan enable at the flops in the next cycle, given the port's next value
  function automatic logic flops_after(logic enable);
    return (pipe_q == '0) ? enable : se_stage[pipe_q-1'b1];
  endfunction

  // The flops see scan enable low from the next cycle on. A stop soon after
  // the start can leave the start's rise in the stages behind a low one.
  function automatic logic flops_stay_low(logic enable);
    logic in_flight;
    in_flight = 1'b0;
    for (int i = 0; i < LNL_SE_PIPE_MAX; i++) begin
      in_flight |= se_stage[i] && (LNL_SE_PIPE_W'(i) < pipe_q);
    end
    return !enable && !in_flight;
  endfunction

  // Tick decision
  assign decide = (state == SEQ_SHIFT) && (session.phase == LNL_PHASE_DECIDE) && !session.stop
      && !rst;
  // A committed launch has already changed scan_enable, and so restarted
  // enable_age, but its setup was met when it was committed
  assign timing_ok = (enable_age >= setup_port - AGE_W'(2)) || launch_committed;
  assign unload_length = unload_record.geometry.chain_length;

  // Passes of the unload: G = ceil(chain_count / 16) for a diagnosis pattern
  assign last_pass = unload_record.diagnose
      ? LNL_PASS_W'((unload_record.geometry.chain_count - 1'b1) >> GROUP_SHIFT) : '0;
  assign pass_end = (unload_count == unload_length - 1'b1);
  assign unload_last = pass_end && (unload_pass == last_pass);
  assign load_last = (load_count == load_length - 1'b1);
  assign capture_los = (cfg.desc[load_code].mode == LNL_CAPTURE_LOS);

  always_comb begin
    do_load   = 1'b0;
    do_unload = 1'b0;
    ready     = 1'b0;
    if (unload_valid && !load_started) begin
      if (unload_record.compare || unload_record.diagnose || unload_record.last || unload_alone
          || (next_valid && next_record.geometry.chain_length != unload_length)) begin
        do_unload = 1'b1;
        ready     = !unload_record.compare || expect_q.valid;
      end else if (next_valid) begin
        do_load   = 1'b1;
        do_unload = 1'b1;
        ready     = slice.valid;
      end
    end else begin
      do_load   = 1'b1;
      do_unload = unload_valid;
      ready     = slice.valid && (load_started || next_valid);
    end
  end

  // Launch commit in C = L - Q - 1, whose phase is (1 - Q) mod 4. Setup is
  // checked as it will stand in the launch tick, Q - 1 cycles on.
  assign launch_tick = do_load && load_last && capture_los;
  assign commit_phase = LNL_PHASE_W'(1) - LNL_PHASE_W'(pipe_q);
  assign commit_setup = (enable_age >= setup_cycles - AGE_W'(1));
  assign commit_armed = (state == SEQ_SHIFT) && (session.phase == commit_phase) && !session.stop
      && launch_tick && (load_started || next_valid) && commit_setup;

  // fill_cycles arrives late, so only this compare and the flop enables
  // follow it
  assign launch_commit = commit_armed && (slice.fill_cycles < LNL_FILL_CYCLES_W'(pipe_q));

  always_ff @(posedge clk) begin
    if (rst || session.start || session.stop || decide) begin
      launch_committed <= 1'b0;
    end else if (launch_commit) begin
      launch_committed <= 1'b1;
    end
  end

  // With Q = 1 the commit falls in the decision cycle and asks for what
  // ready asks for, so only deeper pipelines hold a launch for it
  assign launch_held = launch_tick && !launch_committed && (pipe_q > LNL_SE_PIPE_W'(1));

  assign shift_now = decide && timing_ok && ready && !launch_held;
  assign stall_now = decide && timing_ok && (!ready || launch_held);

  // Queue pops
  assign slice.take = shift_now && do_load;
  assign rec.pop = shift_now && do_load && !load_started && !next_lbist;
  assign expect_q.pop = shift_now && do_unload && unload_record.compare;

  // First load shifts and the flush, for the test points
  assign tp.load = shift_now && do_load && !load_started;
  assign tp.lbist = next_lbist;
  assign tp.pattern = next_record.pattern;
  assign tp.entry = next_record.tp_entry;
  assign tp.flush = shift_now && do_unload && !do_load && unload_last && unload_record.last;

  // Cycles from the last pulse to the next edge. A pending shift counts as 0,
  // so with H - Q = 0 an edge can be registered in the cycle before its pulse.
  assign stop_age = cap.pulse ? EDGE_W'(1) : {1'b0, pulse_age} + 1'b1;
  assign edge_age = shift_q ? '0 : stop_age;
  assign hold_done = (edge_age >= EDGE_W'(hold_port));

  // With H - Q of 0 or 1 the rise after capture is registered in the cycle
  // before the last capture pulse or in that pulse's cycle
  assign rise_early   = (cap.burst_ending && hold_port == '0)
      || (cap.burst_done && hold_port == AGE_W'(1));

  // Control state
  always_comb begin
    state_next  = state;
    enable_next = scan_enable;
    gated_next  = gated_q;

    unique case (state)
      SEQ_IDLE: begin
      end

      SEQ_SHIFT: begin
        if (shift_now && do_load && load_last) begin
          state_next = capture_los ? SEQ_LOS_LAUNCH : SEQ_LOC_HOLD;
        end else if (shift_now && do_unload && !do_load && unload_last && unload_record.last) begin
          state_next = SEQ_END_HOLD;
        end
      end

      // The launch pulse still samples scan enable high at its edge
      SEQ_LOS_LAUNCH: begin
        enable_next = 1'b0;
        state_next  = SEQ_CAPTURE;
      end

      SEQ_LOC_HOLD: begin
        if (hold_done) begin
          enable_next = 1'b0;
          state_next  = SEQ_LOC_SETUP;
        end
      end

      SEQ_LOC_SETUP: begin
        if (enable_age >= setup_port - AGE_W'(3)) begin
          state_next = SEQ_CAPTURE;
        end
      end

      SEQ_CAPTURE: begin
        if (rise_early) begin
          enable_next = 1'b1;
        end
        if (cap.burst_done) begin
          state_next = enable_next ? SEQ_SHIFT : SEQ_RISE;
        end
      end

      SEQ_RISE: begin
        if (hold_done) begin
          enable_next = 1'b1;
          state_next  = SEQ_SHIFT;
        end
      end

      SEQ_END_HOLD: begin
        if (hold_done) begin
          enable_next = 1'b0;
        end
        if (!flops_after(enable_next)) begin
          gated_next = 1'b0;
          state_next = SEQ_IDLE;
        end
      end

      SEQ_STOP: begin
      end

      default: begin
        state_next = SEQ_IDLE;
      end
    endcase

    // Error stop. Halt has already killed any pending pulse, and scan enable
    // now only waits for the hold after the last pulse that did happen. The
    // gates stay closed until the flops see the fall, which may be an LOS
    // fall already on its way, and until no rise is left in the stages.
    if (state != SEQ_IDLE && session.stop) begin
      enable_next = scan_enable;
      gated_next  = gated_q;
      state_next  = SEQ_STOP;
      if (stop_age >= EDGE_W'(hold_port)) begin
        enable_next = 1'b0;
      end
      if (stop_age >= EDGE_W'(hold_cycles) && flops_stay_low(enable_next)) begin
        gated_next = 1'b0;
        state_next = SEQ_IDLE;
      end
    end

    if (session.start) begin
      enable_next = 1'b1;
      gated_next  = 1'b1;
      state_next  = SEQ_SHIFT;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      state       <= SEQ_IDLE;
      scan_enable <= 1'b0;
      gated_q     <= 1'b0;
      enable_age  <= AGE_MAX;
      pulse_age   <= AGE_MAX;
    end else begin
      state       <= state_next;
      scan_enable <= enable_next && !launch_commit;
      gated_q     <= gated_next;
      // A start counts as a rise, because scan enable can still be high
      // from the last session's final hold
      if (session.start || enable_next != scan_enable || launch_commit) begin
        enable_age <= '0;
      end else if (enable_age != AGE_MAX) begin
        enable_age <= enable_age + 1'b1;
      end
      if (session.start) begin
        pulse_age <= AGE_MAX;
      end else if (cap.pulse) begin
        pulse_age <= AGE_W'(1);
      end else if (pulse_age != AGE_MAX) begin
        pulse_age <= pulse_age + 1'b1;
      end
    end
  end

  // Capture requests
  always_ff @(posedge clk) begin
    if (rst || session.start || session.stop) begin
      shift_q       <= 1'b0;
      burst_start_q <= 1'b0;
    end else begin
      shift_q <= shift_now;
      burst_start_q <= (shift_now && do_load && load_last && capture_los)
          || (state == SEQ_LOC_SETUP && state_next == SEQ_CAPTURE);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      desc_q <= LNL_DESC_W'(0);
    end else if (shift_now && do_load && load_last) begin
      desc_q <= cfg.desc[load_code];
    end
  end

  assign cap.gated       = gated_q || session.start;
  assign cap.halt        = session.stop;
  assign cap.shift       = shift_q;
  assign cap.burst_start = burst_start_q;
  assign cap.desc        = desc_q;

  // Load side
  always_ff @(posedge clk) begin
    if (rst || session.start) begin
      lbist_index    <= '0;
      load_started   <= 1'b0;
      load_count     <= '0;
      load_lbist_end <= 1'b0;
    end else if (shift_now && do_load) begin
      load_started <= !load_last;
      load_count   <= load_last ? '0 : load_count + 1'b1;
      if (!load_started) begin
        load_lbist_end <= next_lbist && lbist_final;
        if (next_lbist) begin
          lbist_index <= lbist_index + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      load_record <= '0;
    end else if (shift_now && do_load && !load_started) begin
      load_record <= next_record;
    end
  end

  // Unload side
  // The loaded pattern becomes the unload pattern only when its burst ends,
  // so the unload record and its mask stay put through the last sample.
  always_ff @(posedge clk) begin
    if (rst || session.start) begin
      unload_valid     <= 1'b0;
      unload_count     <= '0;
      unload_pass      <= '0;
      unload_alone     <= 1'b0;
      unload_lbist_end <= 1'b0;
    end else if (state == SEQ_CAPTURE && cap.burst_done) begin
      unload_valid     <= 1'b1;
      unload_count     <= '0;
      unload_pass      <= '0;
      unload_alone     <= 1'b0;
      unload_lbist_end <= load_lbist_end;
    end else if (shift_now && do_unload) begin
      unload_valid <= !unload_last;
      unload_count <= pass_end ? '0 : unload_count + 1'b1;
      unload_alone <= !unload_last && !do_load;
      if (pass_end) begin
        unload_pass <= unload_last ? '0 : unload_pass + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      unload_record <= '0;
    end else if (state == SEQ_CAPTURE && cap.burst_done) begin
      unload_record <= load_record;
    end
  end

  // Recirculation in every pass but the last. The select comes from the
  // unload's flops, so scan_out keeps the partition budget it has at the
  // compactor.
  assign recirculate = unload_valid && !load_started && unload_record.diagnose
      && (unload_pass != last_pass);

  // Scan data and unload strobe
  always_ff @(posedge clk) begin
    if (rst) begin
      scan_in            <= '0;
      sample_q           <= 1'b0;
      unload.compare     <= 1'b0;
      unload.diagnose    <= 1'b0;
      unload.pass        <= '0;
      unload.expect_word <= '0;
      unload.pattern     <= '0;
      unload.slice       <= '0;
      unload.last_shift  <= 1'b0;
      unload.lbist_end   <= 1'b0;
      unload.final_shift <= 1'b0;
    end else begin
      sample_q <= shift_now && do_unload;
      if (shift_now) begin
        scan_in <= ({LNL_CHAINS{do_load}} & slice.data)
            | ({LNL_CHAINS{recirculate}} & (scan_out ^ cfg.chain_polarity));
      end
      if (shift_now && do_unload) begin
        unload.compare     <= unload_record.compare;
        unload.diagnose    <= unload_record.diagnose;
        unload.pass        <= unload_pass;
        unload.expect_word <= unload_record.compare ? expect_q.word : '0;
        unload.pattern     <= unload_record.pattern;
        unload.slice       <= LNL_SLICE_IDX_W'(unload_count);
        unload.last_shift  <= unload_last;
        unload.lbist_end   <= unload_last && unload_lbist_end;
        unload.final_shift <= unload_last && unload_record.last;
      end
    end
  end

  assign unload.sample = sample_q && !session.stop;
  assign unload.mask   = unload_record.mask;

  // Tick strobes
  always_ff @(posedge clk) begin
    if (rst) begin
      shift_tick_q <= 1'b0;
      stall_tick_q <= 1'b0;
    end else begin
      shift_tick_q <= shift_now;
      stall_tick_q <= stall_now;
    end
  end

  assign shift_tick = shift_tick_q && !session.stop;
  assign stall_tick = stall_tick_q;

endmodule
