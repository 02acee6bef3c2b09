// Test program of the in-field testbench: configuration, starts, drains and resets.
package lnl_tb_infield_test_pkg;

  import lnl_tb_pkg::*;
  import lnl_tb_infield_pkg::*;
  import lnl_tb_apb_pkg::*;

  localparam int unsigned RESET_CYCLES = 12;
  localparam int unsigned RESET_SETTLE = 3;
  localparam int unsigned START_MARGIN = 6;
  localparam int unsigned END_MARGIN_CYCLES = 8;
  localparam int unsigned REFUSAL_WATCH = 40;
  localparam int unsigned STALE_RELEASE_DELAY = 3;
  localparam int unsigned SHORT_HOLD = 4;
  localparam logic [31:0] BLOCK_ID = 32'h4C4E_4C31;

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h001;
  localparam logic [11:0] REG_STATUS = 12'h002;
  localparam logic [11:0] REG_PROFILE_CTRL = 12'h040;
  localparam logic [11:0] REG_PROFILE_STATUS = 12'h041;
  localparam logic [11:0] REG_UNMAPPED = 12'h003;
  localparam logic [11:0] REG_LBIST = 12'h008;
  localparam logic [11:0] REG_SE_TIMING = 12'h009;
  localparam logic [11:0] REG_STREAM_BURST = 12'h053;
  localparam logic [11:0] REG_STREAM_TIMING = 12'h054;
  localparam logic [11:0] REG_STREAM_STATUS = 12'h056;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h05C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h05D;
  localparam logic [11:0] REG_VERSION = 12'h03F;
  localparam logic [11:0] REG_TP_TABLE = 12'h068;
  localparam logic [11:0] REG_TP_CTRL = 12'h070;
  localparam logic [11:0] REG_TP_STATUS = 12'h071;
  localparam logic [11:0] REG_CYCLES_LO = 12'h004;
  localparam logic [11:0] REG_CYCLES_HI = 12'h005;
  localparam logic [11:0] REG_PATTERNS = 12'h006;
  localparam logic [11:0] REG_STALLS = 12'h007;
  localparam logic [11:0] REG_SHIFTS = 12'h00B;
  localparam logic [11:0] REG_FAIL_LOG0 = 12'h030;
  localparam logic [11:0] REG_FAIL_LOG1 = 12'h031;
  localparam logic [11:0] REG_FAIL_LOG_STATUS = 12'h032;
  localparam int unsigned TP_ENTRIES = 8;
  localparam logic [31:0] VERSION = 32'h0001_0004;
  // A TP_CTRL write above 8 sets 8
  localparam logic [31:0] TP_CTRL_OVER = 32'h9;
  localparam logic [31:0] TP_CTRL_CLAMPED = 32'h8;
  localparam logic [31:0] CTRL_START = 32'h1;
  localparam logic [31:0] CTRL_ABORT = 32'h2;
  localparam logic [31:0] CTRL_CLEAR_STATUS = 32'h4;
  localparam logic [31:0] PROFILE_ACTIVATE = 32'h2;
  localparam logic [31:0] STATUS_RUNNING = 32'h2;
  // armed, running, done, pass, fail and the error code
  localparam logic [31:0] STATUS_OUTCOME = 32'h0000_0F1F;
  localparam logic [31:0] STATUS_MATCHES = 32'h0000_3000;
  // LBIST fields: N, cell tap and polarity, capture code, hold rate k and only
  localparam logic [31:0] LBIST_FIELDS = 32'hBF7F_FFFF;
  localparam int unsigned LBIST_HOLD_LSB = 28;

  class lnl_tb_infield_test;
    virtual lnl_tb_infield_if pins;
    lnl_tb_apb apb;
    lnl_tb_infield_case first;
    lnl_tb_infield_case second;
    lnl_tb_infield_case third;
    int start_phase = -1;
    string start_override = "";

    function new(virtual lnl_tb_infield_if pins, lnl_tb_infield_case first,
                 lnl_tb_infield_case second);
      this.pins = pins;
      this.first = first;
      this.second = second;
      apb = new(pins);
      void'($value$plusargs("start_phase=%d", start_phase));
      void'($value$plusargs("start=%s", start_override));
    endfunction

    task wait_cycle(int target);
      apb.to_cycle(target);
    endtask

    function void expect_result(string what, apb_result_t result, bit error, logic [31:0] data,
                                logic [31:0] mask);
      check_count++;
      if (result.error != error) begin
        fail($sformatf("%s: %s", what, result.error ? "error response" : "no error response"));
      end else if (!error && (result.data & mask) !== (data & mask)) begin
        fail($sformatf("%s: expected %08h under %08h, seen %08h", what, data, mask, result.data));
      end
    endfunction

    // rst_n low long enough for the core to settle, with the outputs checked in reset
    // The cycle in which rst_n falls is still checked against the case, since
    // the outputs keep their value to its end.
    task core_reset();
      @(negedge pins.clk);
      session_checks = 1'b0;
      sm_checks = 1'b0;
      free_running_checks = 1'b0;
      pins.rst_n = 1'b0;
      apb.abandon = 1'b1;
      // sm_start stays high through the reset and must start nothing
      sm_pulse_cycles.delete();
      sm_pulse_cycles.push_back(-1);
      repeat (RESET_SETTLE + 1) @(posedge pins.clk);
      reset_checks = 1'b1;
      for (int n = RESET_SETTLE + 1; n < RESET_CYCLES; n++) begin
        #0.5ns;
        check_count++;
        if (pins.pready !== 1'b0 || pins.irq !== 1'b0 || pins.sm_busy !== 1'b0 ||
            pins.sm_done !== 1'b0 || pins.sm_pass !== 1'b0 || pins.sm_fail !== 1'b0 ||
            pins.sm_error !== 4'd0 || pins.sm_cycles !== 64'd0) begin
          fail($sformatf(
               "in reset: pready %b irq %b sm_busy %b sm_done %b sm_pass %b sm_fail %b sm_error %0d sm_cycles %0d",
               pins.pready,
               pins.irq,
               pins.sm_busy,
               pins.sm_done,
               pins.sm_pass,
               pins.sm_fail,
               pins.sm_error,
               pins.sm_cycles
               ));
        end
        @(posedge pins.clk);
      end
      reset_checks = 1'b0;
      sm_pulse_cycles.delete();
      session_tag.delete();
      stale_release_cycle = -1;
      start_cycle = -1;
      previous_end_cycle = -1;
      active_case = null;
      @(negedge pins.clk);
      apb.abandon = 1'b0;
      apb.idle_bus();
      pins.rst_n = 1'b1;
      free_running_checks = 1'b1;
    endtask

    // An APB access with its access phase and an sm_start in cycle 1, the
    // first cycle out of reset, so its setup phase is in the last reset cycle.
    // +first_access= picks it: id (the default), tp_status, version, or
    // tp_ctrl_write (a write above 8, which must read back 8). No profile is
    // active, so the start is refused.
    task first_cycle_after_reset();
      apb_result_t result;
      string first_access;
      if (!$value$plusargs("first_access=%s", first_access)) first_access = "id";
      sm_pulse_cycles.push_back(1);
      apb.to_cycle(0);
      case (first_access)
        "id": begin
          apb.transfer(1'b0, REG_ID, '0, 4'h0, 0, result);
          expect_result("ID read in the first cycle after reset", result, 1'b0, BLOCK_ID, '1);
        end
        "tp_status": begin
          apb.transfer(1'b0, REG_TP_STATUS, '0, 4'h0, 0, result);
          expect_result("TP_STATUS read in the first cycle after reset", result, 1'b0, '0, '1);
        end
        "version": begin
          apb.transfer(1'b0, REG_VERSION, '0, 4'h0, 0, result);
          expect_result("VERSION read in the first cycle after reset", result, 1'b0, VERSION, '1);
        end
        "tp_ctrl_write": begin
          apb.transfer(1'b1, REG_TP_CTRL, TP_CTRL_OVER, 4'hF, 0, result);
          expect_result("TP_CTRL write in the first cycle after reset", result, 1'b0, '0, '0);
        end
        default: $fatal(1, "TEST FAILED: unknown first access %s", first_access);
      endcase
      expect_equal("pready cycle of an access phase in cycle 1", 64'(result.ready_cycle), 64'd2);
      watch_refused_start("sm_start in cycle 1");
      if (first_access == "tp_ctrl_write") begin
        apb.read_reg(REG_TP_CTRL, result);
        expect_result("TP_CTRL after the write in cycle 1", result, 1'b0, TP_CTRL_CLAMPED, 32'hF);
      end else begin
        apb.read_reg(REG_TP_CTRL, result);
        expect_result("TP_CTRL after reset", result, 1'b0, 32'h1, 32'hF);
      end
      for (int entry = 0; entry < TP_ENTRIES; entry++) begin
        apb.read_reg(REG_TP_TABLE + 12'(entry), result);
        expect_result($sformatf("TP_TABLE%0d after reset", entry), result, 1'b0, '0, '1);
      end
      apb.read_reg(REG_TP_STATUS, result);
      expect_result("TP_STATUS after reset", result, 1'b0, '0, '1);
      apb.read_reg(REG_STATUS, result);
      expect_result("STATUS after reset", result, 1'b0, 32'h0, '1);
      apb.read_reg(REG_PROFILE_STATUS, result);
      expect_result("PROFILE_STATUS after reset", result, 1'b0, 32'h0, 32'h3);
      apb.read_reg(REG_STREAM_STATUS, result);
      expect_result("STREAM_STATUS after reset", result, 1'b0, 32'h0, '1);
      apb.read_reg(REG_IRQ_STATUS, result);
      expect_result("IRQ_STATUS after reset", result, 1'b0, 32'h0, '1);
    endtask

    task power_up();
      // rst_n falls after time 0 so that the reset synchronizer sees an edge
      // whatever the random power-up state
      #1ps pins.rst_n = 1'b0;
      pins.sm_start = 1'b0;
      repeat (RESET_CYCLES) @(posedge pins.clk);
      @(negedge pins.clk);
      pins.rst_n = 1'b1;
      apb.next_cycle();
    endtask

    // A refused start leaves the pins idle: no busy, no request, no pulse
    task watch_refused_start(string what);
      int last_cycle;
      last_cycle = pins.cycle + REFUSAL_WATCH;
      while (pins.cycle < last_cycle) begin
        #(SAMPLE_DELAY - DRIVE_DELAY);
        check_count++;
        if (pins.sm_busy !== 1'b0 || pins.arvalid !== 1'b0 || pins.scan_enable !== 1'b0) begin
          fail($sformatf(
               "%s: not refused, cycle %0d has sm_busy %b arvalid %b scan_enable %b",
               what,
               pins.cycle,
               pins.sm_busy,
               pins.arvalid,
               pins.scan_enable
               ));
          break;
        end
        apb.next_cycle();
      end
    endtask

    task refused_starts(string when);
      apb_result_t result;
      sm_pulse_cycles.push_back(pins.cycle + 1);
      watch_refused_start({"sm_start ", when});
      apb.write_reg(REG_CTRL, CTRL_START, result);
      expect_result({"CTRL.start ", when}, result, 1'b1, '0, '0);
      watch_refused_start({"CTRL.start ", when});
    endtask

    // Configure, start in the chosen phase and check the session to its end
    task start_session(lnl_tb_infield_case the_case);
      apb_result_t result;
      int pulse;
      string kind;
      if (!the_case.light && !the_case.toggles_given) begin
        $fatal(1, "TEST FAILED: %s has no toggles.txt", the_case.directory);
      end
      if (active_infield != null && start_cycle >= 0)
        previous_end_cycle = start_cycle + active_infield.end_of_session;
      active_case = the_case;
      active_infield = the_case;
      start_cycle = -1;
      session_checks = 1'b0;
      sm_checks = 1'b0;
      free_running_checks = 1'b1;
      irq_cleared_from = -1;
      se_stages = the_case.pipe;
      apb.run_ops(the_case.config_ops);
      apb.write_reg(REG_IRQ_STATUS, 32'h1F, result);
      apb.write_reg(REG_IRQ_ENABLE, 32'(the_case.irq_enable), result);
      if (the_case.activate_late) begin
        refused_starts("before PROFILE_CTRL.activate");
        apb.write_reg(REG_PROFILE_CTRL, PROFILE_ACTIVATE, result);
        expect_result("PROFILE_CTRL.activate", result, 1'b0, '0, '0);
        apb.run_op('{kind: OP_POLL, addr: REG_PROFILE_STATUS, data: 32'h0, mask: 32'h3});
      end

      pulse = pins.cycle + START_MARGIN;
      if (start_phase >= 0) while ((pulse - 1) % 4 != start_phase) pulse++;
      kind = start_override != "" ? start_override : the_case.start_kind;
      session_number++;
      partition_count  = the_case.first_count;
      partition_length = the_case.first_length;
      if (kind == "apb") begin
        apb.transfer(1'b1, REG_CTRL, CTRL_START, 4'hF, pulse - 2, result);
        expect_result("CTRL.start", result, 1'b0, '0, '0);
        expect_equal("CTRL.start pready cycle", 64'(result.ready_cycle), 64'(pulse));
      end else begin
        sm_pulse_cycles.push_back(pulse);
      end
      start_cycle = pulse + 1;
      session_checks = 1'b1;
      sm_checks = 1'b1;
      if (stale_release_cycle == STALE_AT_NEXT_START)
        stale_release_cycle = start_cycle + STALE_RELEASE_DELAY;
      $display("session %0d: %s start, pulse in cycle %0d (phase %0d), S = %0d", session_number,
               kind, pulse, (pulse - 1) % 4, start_cycle);

      run_timed_ops(the_case);
    endtask

    // The core performs an access in its first access-phase cycle, so an
    // access event of cycle c has its setup phase in c - 1, and the abort
    // error falls in the pready cycle. Accesses run in cycle order.
    task run_timed_ops(lnl_tb_infield_case the_case);
      apb_result_t result;
      timed_op_t ops[$];
      timed_op_t op;
      int pick;
      ops = the_case.timed_ops;
      if (the_case.abort_cycle >= 0) begin
        op.cycle = the_case.abort_cycle - 1;
        op.op = '{kind: OP_WRITE, addr: REG_CTRL, data: CTRL_ABORT, mask: '0};
        ops.push_back(op);
      end
      while (ops.size() > 0) begin
        pick = 0;
        foreach (ops[n]) if (ops[n].cycle < ops[pick].cycle) pick = n;
        op = ops[pick];
        ops.delete(pick);
        if (op.op.kind == OP_WRITE) begin
          apb.transfer(1'b1, op.op.addr, op.op.data, 4'hF, start_cycle + op.cycle - 1, result);
          expect_result(
              op.op.addr == REG_CTRL && op.op.data == CTRL_ABORT ? "CTRL.abort" : $sformatf(
              "write 0x%03h in S+%0d", op.op.addr, op.cycle), result, 1'b0, '0, '0);
        end else begin
          apb.transfer(1'b0, op.op.addr, '0, 4'h0, start_cycle + op.cycle - 1, result);
          expect_result($sformatf("read 0x%03h in S+%0d", op.op.addr, op.cycle), result, 1'b0,
                        op.op.data, op.op.mask);
        end
        expect_equal($sformatf("pready cycle of the access in S+%0d", op.cycle),
                     64'(result.ready_cycle), 64'(start_cycle + op.cycle + 1));
      end
    endtask

    task finish_session(lnl_tb_infield_case the_case);
      apb_result_t result;
      int last_cycle;
      wait_cycle(start_cycle + the_case.end_cycle + END_MARGIN_CYCLES);
      wait_cycle(start_cycle + the_case.done_cycle + END_MARGIN_CYCLES);
      last_cycle = pins.cycle + the_case.drain + END_MARGIN_CYCLES;
      while (pins.sm_busy === 1'b1 && pins.cycle < last_cycle) apb.next_cycle();
      apb.run_ops(the_case.final_ops);
      if (the_case.light) begin
        expect_equal("pulse cycles of the session", 64'(shift_pulses_seen + capture_pulses_seen),
                     64'(the_case.pulses));
      end else begin
        expect_equal("rotations checked", 64'(rotations_checked),
                     64'(the_case.rotate_checks.size()));
        check_toggle_total(the_case);
      end

      // IRQ_STATUS clears by writing ones, and irq follows a cycle later. The
      // two failure-log sources hold while the log does, so they stay set
      // unless the final checks popped the log.
      apb.write_reg(REG_IRQ_STATUS, 32'h1F, result);
      expect_result("IRQ_STATUS clear", result, 1'b0, '0, '0);
      irq_cleared_from = result.ready_cycle + 2;
      apb.read_reg(REG_IRQ_STATUS, result);
      if (the_case.irq_after_clear_given) begin
        expect_result("IRQ_STATUS after its clear", result, 1'b0, 32'(the_case.irq_after_clear),
                      32'(the_case.irq_after_clear_mask));
      end else begin
        expect_result("IRQ_STATUS after its clear", result, 1'b0,
                      32'(the_case.irq_status & 5'b11000), 32'h1F);
      end
      $display(
          "session %0d done: %0d shift and %0d capture pulses, %0d loads and %0d rotations checked",
          session_number, shift_pulses_seen, capture_pulses_seen, loads_checked, rotations_checked);
    endtask

    task run_session(lnl_tb_infield_case the_case);
      start_session(the_case);
      finish_session(the_case);
    endtask

    // First session ends with beats owed; starts are refused until the drain
    // ends, and its stale beats come back during the second session
    task drain_then_second_session();
      apb_result_t result;
      start_session(first);
      wait_cycle(start_cycle + first.done_cycle + 1);
      check_count++;
      if (pins.sm_busy !== 1'b1) fail("no drain after the first session: the case owes no beats");
      apb.read_reg(REG_STREAM_STATUS, result);
      expect_result("STREAM_STATUS.draining", result, 1'b0, 32'h1, 32'h1);
      sm_pulse_cycles.push_back(pins.cycle + 1);
      apb.write_reg(REG_CTRL, CTRL_START, result);
      expect_result("CTRL.start while draining", result, 1'b1, '0, '0);
      finish_session(first);
      stale_release_cycle = STALE_AT_NEXT_START;
      run_session(second);
    endtask

    // The second case started as early as the rules allow after the first
    // session, while that one may still hold scan enable high: sm_start in the
    // first cycle with done seen, or CTRL.start performed in that cycle
    task restart_after_done(string kind);
      apb_result_t result;
      int pulse;
      if (second.pipe != first.pipe) begin
        $fatal(1, "TEST FAILED: a restart in the hold needs the same Q in both cases");
      end
      start_session(first);
      pulse = start_cycle + first.done_cycle + (kind == "apb" ? 1 : 0);
      if (kind == "apb") begin
        fork
          begin
            apb.transfer(1'b1, REG_CTRL, CTRL_START, 4'hF, pulse - 2, result);
            expect_result("CTRL.start in the first cycle with done seen", result, 1'b0, '0, '0);
            expect_equal("CTRL.start pready cycle", 64'(result.ready_cycle), 64'(pulse));
          end
        join_none
      end else begin
        sm_pulse_cycles.push_back(pulse);
      end

      // Hand the first session over as the tail just before the next start
      wait_cycle(pulse);
      previous_end_cycle = start_cycle + first.end_of_session;
      tail_case = first;
      tail_start = start_cycle;
      active_case = second;
      active_infield = second;
      start_cycle = pulse + 1;
      partition_count = second.first_count;
      partition_length = second.first_length;
      session_number++;
      $display("session %0d: %s start, pulse in cycle %0d, S = S+%0d of the previous session",
               session_number, kind, pulse, start_cycle - tail_start);
      wait fork;
      finish_session(second);
      tail_case = null;
    endtask

    // A SE_TIMING write performed in the first cycle with done seen must not
    // change the hold that the ended session is still in
    task hold_write_after_done();
      apb_result_t result;
      logic [31:0] timing;
      timing = 32'h0;
      foreach (first.config_ops[n]) begin
        if (first.config_ops[n].kind == OP_WRITE && first.config_ops[n].addr == REG_SE_TIMING)
          timing = first.config_ops[n].data;
      end
      if (timing == 32'h0) $fatal(1, "TEST FAILED: the case writes no SE_TIMING");
      timing[15:8] = 8'(SHORT_HOLD);
      start_session(first);
      apb.transfer(1'b1, REG_SE_TIMING, timing, 4'hF, start_cycle + first.done_cycle - 1, result);
      expect_result("SE_TIMING write in the first cycle with done seen", result, 1'b0, '0, '0);
      finish_session(first);
      apb.read_reg(REG_SE_TIMING, result);
      expect_result("SE_TIMING after the write", result, 1'b0, timing, 32'h0000_7F7F);
    endtask

    // Reset at an event of the session, then the first-cycle accesses and a clean session
    task reset_in_session(string what, int offset);
      apb_result_t result;
      start_session(first);
      case (what)
        "burst": begin
          wait_cycle(start_cycle + offset);
          while (!(outstanding_beats > 0 && last_return_cycle == pins.cycle - 1)) apb.next_cycle();
        end
        "apb": begin
          // a read whose access phase meets the reset
          fork
            apb.transfer(1'b0, REG_STATUS, '0, 4'h0, start_cycle + offset, result);
          join_none
          wait_cycle(start_cycle + offset + 1);
        end
        default: wait_cycle(start_cycle + offset);
      endcase
      $display("core reset in cycle S+%0d (%s)", pins.cycle - start_cycle, what);
      core_reset();
      wait fork;
      first_cycle_after_reset();
      run_session(first);
    endtask

    // Error responses and locks while a session runs, range checks after it
    task register_rules(int offset);
      apb_result_t result;
      start_session(first);
      wait_cycle(start_cycle + offset);
      apb.read_reg(REG_STATUS, result);
      expect_result("STATUS in a session", result, 1'b0, STATUS_RUNNING, 32'h1F);
      apb.write_reg(REG_STATUS, 32'h0, result);
      expect_result("write to read-only STATUS", result, 1'b1, '0, '0);
      apb.read_reg(REG_UNMAPPED, result);
      expect_result("read of an unmapped address", result, 1'b1, '0, '0);
      apb.write_reg(REG_STREAM_TIMING, 32'h0040_0010, result);
      expect_result("STREAM_TIMING locked in a session", result, 1'b1, '0, '0);
      apb.write_reg(REG_CTRL, CTRL_CLEAR_STATUS, result);
      expect_result("CTRL.clear status in a session", result, 1'b0, '0, '0);
      apb.transfer(1'b1, REG_IRQ_ENABLE, 32'h1F, 4'h1, -1, result);
      expect_result("IRQ_ENABLE write with pstrb 0x1", result, 1'b1, '0, '0);
      apb.read_reg(REG_IRQ_ENABLE, result);
      expect_result("IRQ_ENABLE after a partial-strobe write", result, 1'b0, 32'(first.irq_enable),
                    32'h1F);
      apb.write_reg(REG_IRQ_ENABLE, 32'(first.irq_enable), result);
      expect_result("IRQ_ENABLE writable in a session", result, 1'b0, '0, '0);
      locked_test_points();
      finish_session(first);

      apb.write_reg(REG_STREAM_BURST, 32'h0000_0400, result);
      expect_result("STREAM_BURST with burst length 0", result, 1'b1, '0, '0);
      apb.write_reg(REG_STREAM_BURST, 32'h0000_0911, result);
      expect_result("STREAM_BURST with burst length 17", result, 1'b1, '0, '0);
      apb.write_reg(REG_STREAM_BURST, 32'h0000_0910, result);
      expect_result("STREAM_BURST with 9 outstanding", result, 1'b1, '0, '0);
      apb.write_reg(REG_STREAM_TIMING, 32'h0040_0000, result);
      expect_result("STREAM_TIMING with period 0", result, 1'b1, '0, '0);
      apb.write_reg(REG_STREAM_TIMING, 32'h0000_0010, result);
      expect_result("STREAM_TIMING with start delay 0", result, 1'b1, '0, '0);
      apb.write_reg(REG_PROFILE_CTRL, 32'h3, result);
      expect_result("PROFILE_CTRL with commit and activate", result, 1'b1, '0, '0);
      apb.write_reg(REG_STREAM_BURST, 32'h0000_0810, result);
      expect_result("STREAM_BURST 16 x 8", result, 1'b0, '0, '0);
      apb.read_reg(REG_STREAM_BURST, result);
      expect_result("STREAM_BURST read back", result, 1'b0, 32'h0000_0810, 32'h0000_0F3F);
    endtask

    // TP_TABLE and TP_CTRL refuse a write in a session and keep their value,
    // and TP_STATUS refuses every write
    task locked_test_points();
      apb_result_t result;
      logic [31:0] kept;
      for (int address = REG_TP_TABLE; address <= REG_TP_CTRL; address++) begin
        apb.read_reg(12'(address), result);
        expect_result($sformatf("read 0x%03h in a session", address), result, 1'b0, '0, '0);
        kept = result.data;
        apb.write_reg(12'(address), ~kept, result);
        expect_result($sformatf("write 0x%03h in a session", address), result, 1'b1, '0, '0);
        apb.read_reg(12'(address), result);
        expect_result($sformatf("0x%03h after the refused write", address), result, 1'b0, kept, '1);
      end
      apb.write_reg(REG_TP_STATUS, '0, result);
      expect_result("write to read-only TP_STATUS", result, 1'b1, '0, '0);
      // the refusals count only while the session still runs
      apb.read_reg(REG_STATUS, result);
      expect_result("STATUS after the test-point writes", result, 1'b0, STATUS_RUNNING, 32'h1F);
    endtask

    // Stream registers refuse writes in a session and in the drain that
    // follows it, and take a write again in the first cycle after the drain.
    // The drain runs to its limit because the case holds a lost word back.
    task stream_locks(int offset);
      apb_result_t result;
      reg_op_t edge_op;
      int lock_edge;
      int drain_over;
      bit refused;
      if (!$value$plusargs("lock_edge=%d", lock_edge)) lock_edge = 0;
      start_session(first);
      wait_cycle(start_cycle + offset);
      apb.run_ops(first.lock_ops);
      wait_cycle(start_cycle + first.done_cycle + 1);
      check_count++;
      if (pins.sm_busy !== 1'b1) fail("no drain after the session: the case owes no beats");
      apb.run_ops(first.lock_ops);

      // first cycle with STREAM_STATUS.draining low
      drain_over = start_cycle + first.end_of_session + first.drain + 1;
      edge_op = first.lock_ops[0];
      refused = lock_edge < 0;
      apb.transfer(1'b1, edge_op.addr, edge_op.data, 4'hF, drain_over + lock_edge - 1, result);
      expect_result($sformatf(
                    "write 0x%03h performed in cycle %0d, drain over in %0d",
                    edge_op.addr,
                    result.ready_cycle - 1,
                    drain_over
                    ), result, refused, '0, '0);
      apb.read_reg(edge_op.addr, result);
      expect_result($sformatf("read-back of 0x%03h", edge_op.addr), result, 1'b0,
                    refused ? first.lock_ops[1].data : edge_op.data, first.lock_ops[1].mask);
      finish_session(first);
      stale_release_cycle = STALE_AT_NEXT_START;
      run_session(second);
    endtask

    // Every transfer with junk on the APB inputs between clk edges, while the
    // APB and AXI outputs may change at clk edges only
    task apb_pins(int offset);
      apb_result_t result;
      apb.glitch = 1'b1;
      flop_output_checks = 1'b1;
      apb.read_reg(REG_ID, result);
      expect_result("ID", result, 1'b0, BLOCK_ID, '1);
      apb.read_reg(REG_UNMAPPED, result);
      expect_result("read of an unmapped address", result, 1'b1, '0, '0);
      apb.write_reg(REG_STATUS, 32'h0, result);
      expect_result("write to read-only STATUS", result, 1'b1, '0, '0);
      apb.transfer(1'b1, REG_IRQ_ENABLE, 32'h1F, 4'h3, -1, result);
      expect_result("IRQ_ENABLE write with pstrb 0x3", result, 1'b1, '0, '0);
      apb.write_reg(REG_STREAM_BURST, 32'h0000_0900, result);
      expect_result("STREAM_BURST with burst length 0", result, 1'b1, '0, '0);
      apb.write_reg(REG_STREAM_TIMING, 32'h0000_0010, result);
      expect_result("STREAM_TIMING with start delay 0", result, 1'b1, '0, '0);
      apb.write_reg(REG_CTRL, CTRL_START, result);
      expect_result("CTRL.start with no committed profile", result, 1'b1, '0, '0);
      start_session(first);
      wait_cycle(start_cycle + offset);
      apb.run_ops(first.lock_ops);
      apb.write_reg(REG_CTRL, CTRL_START, result);
      expect_result("CTRL.start in a session", result, 1'b1, '0, '0);
      apb.read_reg(REG_STATUS, result);
      expect_result("STATUS in a session", result, 1'b0, STATUS_RUNNING, 32'h1F);
      finish_session(first);
    endtask

    // LBIST.hold resets to 0, takes every k before a session, refuses a
    // write while the session runs and takes one again after done
    task lbist_hold_register(int offset);
      apb_result_t result;
      logic [31:0] configured;
      logic [31:0] changed;
      apb.read_reg(REG_LBIST, result);
      expect_result("LBIST after reset", result, 1'b0, 32'h0, '1);
      for (int k = 0; k < 4; k++) begin
        changed = 32'(k) << LBIST_HOLD_LSB | 32'h0000_0005;
        apb.write_reg(REG_LBIST, changed, result);
        expect_result($sformatf("LBIST write with hold %0d", k), result, 1'b0, '0, '0);
        apb.read_reg(REG_LBIST, result);
        expect_result($sformatf("LBIST with hold %0d", k), result, 1'b0, changed, '1);
      end

      configured = 32'h0;
      foreach (first.config_ops[n]) begin
        if (first.config_ops[n].kind == OP_WRITE && first.config_ops[n].addr == REG_LBIST)
          configured = first.config_ops[n].data & LBIST_FIELDS;
      end
      changed = configured ^ 32'h3 << LBIST_HOLD_LSB;
      start_session(first);
      wait_cycle(start_cycle + offset);
      apb.write_reg(REG_LBIST, changed, result);
      expect_result("LBIST write in a session", result, 1'b1, '0, '0);
      apb.read_reg(REG_LBIST, result);
      expect_result("LBIST after the refused write", result, 1'b0, configured, '1);
      apb.read_reg(REG_STATUS, result);
      expect_result("STATUS after the LBIST write", result, 1'b0, STATUS_RUNNING, 32'h1F);
      finish_session(first);

      apb.write_reg(REG_LBIST, changed, result);
      expect_result("LBIST write after done", result, 1'b0, '0, '0);
      apb.read_reg(REG_LBIST, result);
      expect_result("LBIST after done", result, 1'b0, changed, '1);
    endtask

    // Start of a case whose configuration is already in place, with the
    // sm_start pulse or the CTRL.start pready in cycle pulse. The session
    // before is checked as the tail up to the cycle before the new start.
    task start_configured(lnl_tb_infield_case the_case, string kind, int pulse);
      apb_result_t result;
      previous_end_cycle = start_cycle + active_infield.end_of_session;
      tail_case = active_infield;
      tail_start = start_cycle;
      active_case = the_case;
      active_infield = the_case;
      start_cycle = pulse + 1;
      partition_count = the_case.first_count;
      partition_length = the_case.first_length;
      session_number++;
      $display("session %0d: %s start, pulse in cycle %0d, S = %0d", session_number, kind, pulse,
               start_cycle);
      if (kind == "apb") begin
        apb.transfer(1'b1, REG_CTRL, CTRL_START, 4'hF, pulse - 2, result);
        expect_result("CTRL.start in the first cycle after the drain", result, 1'b0, '0, '0);
        expect_equal("CTRL.start pready cycle", 64'(result.ready_cycle), 64'(pulse));
      end else begin
        sm_pulse_cycles.push_back(pulse);
      end

      // The earlier session cleared IRQ_STATUS, so irq stays low up to the new done
      wait_cycle(start_cycle);
      irq_cleared_from = -1;
      tail_case = null;
    endtask

    // A session cut at its drain limit leaves the beats it still owes on its
    // tag. Fifteen sessions later that tag is next, and every start is refused
    // until the held beats have come back. The first start after the last of
    // them is taken and runs the same case as the session before.
    task tag_reuse(string kind);
      apb_result_t result;
      lnl_tb_infield_case owing;
      lnl_tb_infield_case last;
      int owed;
      int release_cycle;
      int last_beat;
      int owing_start;

      owing = new(second.directory);
      owing.read();
      last = new(second.directory);
      last.read();
      foreach (owing.final_ops[n]) begin
        if (owing.final_ops[n].kind == OP_READ && owing.final_ops[n].addr == REG_STREAM_STATUS)
          owing.final_ops[n].data[0] = 1'b1;
      end

      // Cut session
      run_session(first);
      check_count++;
      if (pins.sm_busy !== 1'b0) fail("sm_busy still high after the drain limit");

      // Fourteen sessions on fresh tags, by sm_start and CTRL.start in turn
      for (int n = 1; n < TAGS - 1; n++) begin
        start_override = n % 2 == 1 ? "apb" : "sm";
        run_session(second);
      end
      start_override = "sm";
      check_count++;
      if (next_tag_forgotten != 0) fail("beats owed on the next tag before its turn");

      // The session before the reuse: draining from its cycle S + 1
      start_session(owing);
      owing_start = start_cycle;
      if (kind == "apb") begin
        apb.transfer(1'b0, REG_STREAM_STATUS, '0, 4'h0, owing_start - 1, result);
        expect_result("STREAM_STATUS.draining read in cycle S", result, 1'b0, 32'h0, 32'h1);
        apb.transfer(1'b0, REG_STREAM_STATUS, '0, 4'h0, owing_start + 2, result);
        expect_result("STREAM_STATUS.draining read in cycle S + 3", result, 1'b0, 32'h1, 32'h1);
      end else begin
        apb.transfer(1'b0, REG_STREAM_STATUS, '0, 4'h0, owing_start, result);
        expect_result("STREAM_STATUS.draining read in cycle S + 1", result, 1'b0, 32'h1, 32'h1);
      end
      finish_session(owing);
      start_override = "";
      owed = next_tag_forgotten;
      check_count++;
      if (owed == 0) fail("no beats owed on the next tag: the cut session left none");
      $display("%0d forgotten beats owed on the next tag", owed);

      // Refused starts, with the stream registers locked and the ended
      // session's registers untouched
      apb.read_reg(REG_STREAM_STATUS, result);
      expect_result("STREAM_STATUS.draining after done", result, 1'b0, 32'h1, 32'h1);
      sm_pulse_cycles.push_back(pins.cycle + 1);
      apb.write_reg(REG_CTRL, CTRL_START, result);
      expect_result("CTRL.start on a tag with beats owed", result, 1'b1, '0, '0);
      apb.run_ops(owing.lock_ops);
      foreach (owing.final_ops[n]) begin
        if (owing.final_ops[n].addr != REG_IRQ_STATUS) apb.run_op(owing.final_ops[n]);
      end
      apb.read_reg(REG_IRQ_STATUS, result);
      expect_result("IRQ_STATUS after the refused starts", result, 1'b0, 32'h0, 32'h1F);
      check_count++;
      if (next_tag_forgotten != owed) fail("forgotten beats came back before their release");

      // The memory returns the held beats back to back, the last in cycle
      // last_beat. An sm_start in that cycle is refused, and the start in
      // the cycle after it is taken.
      release_cycle = pins.cycle + START_MARGIN;
      last_beat = release_cycle + owed;
      stale_release_cycle = release_cycle;
      sm_pulse_cycles.push_back(last_beat);
      if (kind == "apb") begin
        apb.transfer(1'b1, REG_CTRL, CTRL_START, 4'hF, last_beat - 3, result);
        expect_result("CTRL.start performed two cycles before the last owed beat", result, 1'b1, '0,
                      '0);
        start_configured(last, "apb", last_beat + 2);
      end else begin
        start_configured(last, "sm", last_beat + 1);
      end
      expect_equal("cycle of the beat that clears the count", 64'(forgotten_cleared_cycle),
                   64'(last_beat));
      finish_session(last);
    endtask

    // CTRL.clear status after done: done, pass, fail, the error code and the
    // counters clear at the end of the pready cycle, and the signature-match
    // bits keep the values that the ended session's final checks read
    task clear_status(lnl_tb_infield_case ended);
      apb_result_t result;
      logic [31:0] signature_matches;
      logic [31:0] known;
      logic [11:0] counters[5];
      counters = '{REG_CYCLES_LO, REG_CYCLES_HI, REG_PATTERNS, REG_STALLS, REG_SHIFTS};
      signature_matches = '0;
      known = '0;
      foreach (ended.final_ops[n]) begin
        if (ended.final_ops[n].kind == OP_READ && ended.final_ops[n].addr == REG_STATUS) begin
          known = ended.final_ops[n].mask & STATUS_MATCHES;
          signature_matches = ended.final_ops[n].data & known;
        end
      end
      sm_checks = 1'b0;
      apb.write_reg(REG_CTRL, CTRL_CLEAR_STATUS, result);
      expect_result("CTRL.clear status after done", result, 1'b0, '0, '0);
      expect_equal("cycle after the CTRL.clear status pready", 64'(pins.cycle),
                   64'(result.ready_cycle + 1));
      #(SAMPLE_DELAY - DRIVE_DELAY);
      check_count++;
      if (pins.sm_done !== 1'b0 || pins.sm_pass !== 1'b0 || pins.sm_fail !== 1'b0 ||
          pins.sm_error !== 4'd0 || pins.sm_cycles !== 64'd0 || pins.sm_busy !== 1'b0) begin
        fail($sformatf(
             "cycle %0d after CTRL.clear status: sm_done %b sm_pass %b sm_fail %b sm_error %0d sm_cycles %0d sm_busy %b",
             pins.cycle,
             pins.sm_done,
             pins.sm_pass,
             pins.sm_fail,
             pins.sm_error,
             pins.sm_cycles,
             pins.sm_busy
             ));
      end
      apb.read_reg(REG_STATUS, result);
      expect_result("STATUS after CTRL.clear status", result, 1'b0, signature_matches,
                    STATUS_OUTCOME | known);
      foreach (counters[n]) begin
        apb.read_reg(counters[n], result);
        expect_result($sformatf("0x%03h after CTRL.clear status", counters[n]), result, 1'b0, '0,
                      '1);
      end
    endtask

    // The failure log holds no entry, so both entry words read zero
    task empty_fail_log_reads(string when);
      apb_result_t result;
      apb.read_reg(REG_FAIL_LOG_STATUS, result);
      expect_result({"FAIL_LOG_STATUS ", when}, result, 1'b0, '0, '1);
      apb.read_reg(REG_FAIL_LOG0, result);
      expect_result({"FAIL_LOG0 ", when}, result, 1'b0, '0, '1);
      apb.read_reg(REG_FAIL_LOG1, result);
      expect_result({"FAIL_LOG1 ", when}, result, 1'b0, '0, '1);
    endtask

    task run(string scenario, int event_offset);
      power_up();
      case (scenario)
        "session": run_session(first);
        "two_sessions": begin
          run_session(first);
          run_session(second);
        end
        "three_sessions": begin
          if (third == null) $fatal(1, "TEST FAILED: three_sessions needs +third_case=DIR");
          run_session(first);
          run_session(second);
          run_session(third);
        end
        "clear_status_between": begin
          run_session(first);
          clear_status(first);
          run_session(second);
          if (third != null) run_session(third);
        end
        "fail_log_empty": begin
          empty_fail_log_reads("after the power-up reset");
          run_session(first);
          run_session(second);
          core_reset();
          empty_fail_log_reads("after a core reset");
        end
        "drain_refusal": drain_then_second_session();
        "restart_sm": restart_after_done("sm");
        "restart_apb": restart_after_done("apb");
        "hold_write": hold_write_after_done();
        "reset_burst": reset_in_session("burst", event_offset);
        "reset_capture": reset_in_session("capture", event_offset);
        "reset_apb": reset_in_session("apb", event_offset);
        "register_rules": register_rules(event_offset);
        "lbist_hold_register": lbist_hold_register(event_offset);
        "stream_locks": stream_locks(event_offset);
        "apb_pins": apb_pins(event_offset);
        "tag_reuse_sm": tag_reuse("sm");
        "tag_reuse_apb": tag_reuse("apb");
        "first_cycle": begin
          core_reset();
          first_cycle_after_reset();
          run_session(first);
        end
        default: $fatal(1, "TEST FAILED: unknown scenario %s", scenario);
      endcase
    endtask
  endclass

endpackage
