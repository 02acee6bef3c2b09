// Test program of the top-level testbench: configuration, sessions and resets.
package lnl_tb_test_pkg;

  import lnl_tb_pkg::*;
  import lnl_tb_jtag_pkg::*;

  localparam int unsigned RESET_CYCLES = 12;
  localparam int unsigned SYNC_MARGIN_TICKS = 4;
  localparam int unsigned END_MARGIN_CYCLES = 8;
  localparam int unsigned SHORT_HOLD = 4;
  localparam logic [31:0] IDCODE = 32'h1A4E_1C01;
  localparam logic [31:0] BLOCK_ID = 32'h4C4E_4C31;
  localparam logic [11:0] CLEARED_COUNTERS[5] = '{12'h004, 12'h005, 12'h006, 12'h007, 12'h00B};
  localparam logic [11:0] REG_LBIST = 12'h008;
  localparam int unsigned LBIST_HOLD_LSB = 28;
  localparam logic [31:0] LBIST_HOLD_MASK = 32'h3000_0000;
  localparam logic [11:0] REG_CTRL = 12'h001;
  localparam logic [11:0] REG_STATUS = 12'h002;
  localparam logic [11:0] REG_FAIL_LOG0 = 12'h030;
  localparam logic [11:0] REG_FAIL_LOG1 = 12'h031;
  localparam logic [11:0] REG_FAIL_LOG_STATUS = 12'h032;
  localparam logic [31:0] CTRL_START = 32'h1;
  localparam logic [31:0] CTRL_ABORT = 32'h2;
  localparam logic [31:0] STATUS_ARMED_RUNNING = 32'h3;
  localparam logic [31:0] STATUS_DONE = 32'h4;
  localparam logic [31:0] STATUS_MATCH = 32'h3000;
  localparam int unsigned ERROR_CODE_LSB = 8;
  localparam logic [31:0] ERROR_ABORT = 32'h6;
  // An abort while armed is performed this many cycles after the STATUS read
  // that sees the core armed, and some 20 cycles before the sync word is compared
  localparam int unsigned ARMED_ABORT_DELAY = 300;
  localparam int unsigned ARMED_ABORT_LEAD = 20;

  class lnl_tb_test;
    virtual lnl_tb_if pins;
    lnl_tb_jtag jtag;
    lnl_tb_case the_case;
    lnl_tb_case next_case;
    lnl_tb_case third_case;

    function new(virtual lnl_tb_if pins, lnl_tb_case the_case, lnl_tb_case next_case);
      this.pins = pins;
      this.the_case = the_case;
      this.next_case = next_case == null ? the_case : next_case;
      jtag = new(pins);
    endfunction

    task wait_cycle(int target);
      while (pins.cycle < target) @(posedge pins.clk);
    endtask

    task expect_idcode(string when);
      logic [31:0] idcode;
      jtag.read_idcode(idcode);
      expect_equal({"IDCODE ", when}, 64'(idcode), 64'(IDCODE));
    endtask

    task power_up();
      // rst_n falls after time 0 so that the reset synchronizer sees an
      // edge whatever the random power-up state
      #1ps pins.rst_n = 1'b0;
      repeat (RESET_CYCLES) @(posedge pins.clk);
      @(negedge pins.clk);
      pins.rst_n = 1'b1;
      jtag.reset_trst();
      jtag.reset_tms();
      expect_idcode("after power-up");
      check_bypass(4'b1111);
      check_bypass(4'b0110);
    endtask

    // BYPASS and unused codes select a one-bit register that captures 0
    task check_bypass(logic [3:0] code);
      logic [ 3:0] captured;
      logic [63:0] out;
      jtag.ir_scan(code, captured);
      expect_equal("IR capture", 64'(captured), 64'(4'b0001));
      jtag.dr_scan(9, 64'h0A5, out);
      expect_equal($sformatf("bypass register under IR %b", code), out & 64'h1FF, 64'h14A);
    endtask

    // Core reset from the falling clk edge of the present cycle. Reset entry
    // timing is left open, so the reset values are checked from the third
    // rising edge with rst_n low, and from then on in every cycle until the next
    // session starts. A register request is shifted in meanwhile, and its
    // Update-DR meets the first tck cycle after the release, where it must be
    // refused.
    task core_reset();
      logic [63:0] out;
      bit seen;
      @(negedge pins.clk);
      session_checks = 1'b0;
      free_running_checks = 1'b0;
      pins.rst_n = 1'b0;
      if (start_cycle >= 0)
        $display("core reset from the middle of cycle S+%0d", pins.cycle - start_cycle);
      start_cycle = -1;
      active_case = null;
      sync_tick   = -1;
      repeat (3) @(posedge pins.clk);
      reset_quiet = 1'b1;
      jtag.shift_request_to_pause({32'h0, 12'h002, 1'b0, 1'b1});
      repeat (RESET_CYCLES) @(posedge pins.clk);

      // sync word in the first tick after the release must start nothing
      sync_tick = 0;
      jtag.step(1'b1, 1'b0, seen);
      @(negedge pins.tck);
      pins.rst_n = 1'b1;
      jtag.drive(1'b1, 1'b0);
      @(posedge pins.tck);
      jtag.step(1'b0, 1'b0, seen);
      jtag.dr_scan(REG_DR_W, '0, out);
      check_count++;
      if (!out[2]) fail("request in the first tck cycle after the core reset was not refused");
      free_running_checks = 1'b1;
      wait_cycle(12);
      sync_tick = -1;
    endtask

    // The case again, started as early as the rules allow while the first
    // session may still hold scan enable high: CTRL.start performed in the
    // first cycle with done seen, and the sync word on the first tick whose
    // phase-2 cycle sees the core armed (from the second cycle after the write)
    task restart_after_done();
      int write_cycle;
      int tick;
      if (the_case.done_from < 0) $fatal(1, "TEST FAILED: the case gives no done cycle");
      run_session(the_case, -2, "");
      write_cycle = start_cycle + the_case.done_from;
      fork
        jtag.run_timed_op('{kind: OP_WRITE, addr: 12'h001, data: 32'h1, mask: 32'h0},
                          write_cycle);
      join_none
      tick = (write_cycle + 2) / 4;
      if (next_case.pipe != the_case.pipe) begin
        $fatal(1, "TEST FAILED: a restart in the hold needs the same Q in both cases");
      end

      // The tester computes a tick's value at its phase-0 edge
      wait_cycle(write_cycle - 3);
      tail_case = the_case;
      tail_start = start_cycle;
      active_case = next_case;
      start_cycle = 4 * tick + 4;
      sync_tick = tick;
      partition_count = next_case.first_count;
      partition_length = next_case.first_length;
      $display("restart: CTRL.start in cycle S+%0d, sync word on tick %0d, next S = S+%0d",
               the_case.done_from, tick, start_cycle - tail_start);
      wait fork;
      finish_session(next_case);
      tail_case = null;
    endtask

    // A SE_TIMING write performed in the first cycle with done seen must not
    // change the hold that the ended session is still in
    task hold_write_after_done();
      logic [31:0] timing;
      if (the_case.done_from < 0) $fatal(1, "TEST FAILED: the case gives no done cycle");
      run_session(the_case, -2, "");
      timing = 32'h0;
      foreach (the_case.config_ops[n]) begin
        if (the_case.config_ops[n].kind == OP_WRITE && the_case.config_ops[n].addr == 12'h009)
          timing = the_case.config_ops[n].data;
      end
      if (timing == 32'h0) $fatal(1, "TEST FAILED: the case writes no SE_TIMING");
      timing[15:8] = 8'(SHORT_HOLD);
      jtag.run_timed_op('{kind: OP_WRITE, addr: 12'h009, data: timing, mask: 32'h0},
                        start_cycle + the_case.done_from);
      finish_session(the_case);
      jtag.run_op('{kind: OP_READ, addr: 12'h009, data: timing, mask: 32'h0007_7F7F});
    endtask

    // Configure and arm, then run the case to its final register checks
    // (reset_offset -2 returns once the session is armed)
    task run_session(lnl_tb_case the_case, int reset_offset, string reset_kind);
      int tick;
      if (!the_case.toggles_given) begin
        $fatal(1, "TEST FAILED: %s has no toggles.txt", the_case.directory);
      end
      active_case = the_case;
      sync_tick = -1;
      start_cycle = -1;
      free_running_checks = 1'b1;
      se_stages = the_case.pipe;
      jtag.run_ops(the_case.config_ops);

      tick = (pins.cycle + 1) / 4 + SYNC_MARGIN_TICKS;
      start_cycle = 4 * tick + 4;
      partition_count = the_case.first_count;
      partition_length = the_case.first_length;
      session_checks = 1'b1;
      sync_tick = tick;
      $display("sync word on tick %0d, start cycle S = %0d", tick, start_cycle);

      // Accesses the case places in given cycles, such as an abort or a status probe
      foreach (the_case.timed_ops[n]) begin
        jtag.run_timed_op(the_case.timed_ops[n].op, start_cycle + the_case.timed_ops[n].cycle);
      end

      if (reset_offset == -2) return;
      if (reset_offset >= 0) begin
        wait_cycle(start_cycle + reset_offset);
        $display("%s reset in cycle S+%0d", reset_kind, pins.cycle - start_cycle);
        case (reset_kind)
          "core": return;
          "access": access_during_session();
          "lbist_hold": lbist_hold_in_session(the_case);
          "request": reset_during_request();
          default: begin
            if (reset_kind == "trst") jtag.reset_trst();
            else jtag.reset_tms();
            expect_idcode("in the first tck cycle after the TAP reset");
            jtag.run_op('{kind: OP_READ, addr: 12'h002, data: 32'h0, mask: 32'h0});
          end
        endcase
      end

      finish_session(the_case);
    endtask

    task finish_session(lnl_tb_case the_case);
      wait_cycle(start_cycle + the_case.end_cycle + END_MARGIN_CYCLES);
      if (fault_pattern >= 0) check_fault_status();
      else jtag.run_ops(the_case.final_ops);
      $display("session done: %0d shift and %0d capture pulses, %0d loads checked, %0d words",
               shift_pulses_seen, capture_pulses_seen, loads_checked, words_driven);
      if (rotations_checked != the_case.rotate_checks.size()) begin
        fail($sformatf(
             "%0d of %0d rotations were checked", rotations_checked, the_case.rotate_checks.size()
             ));
      end
      check_toggle_total(the_case);
      if (words_driven != the_case.stream_word.size()) begin
        fail($sformatf(
             "only %0d of %0d stream words were driven", words_driven, the_case.stream_word.size()
             ));
      end
    endtask

    // LBIST as the case writes it
    function logic [31:0] lbist_written(lnl_tb_case the_case);
      logic [31:0] written;
      written = '0;
      foreach (the_case.config_ops[n]) begin
        if (the_case.config_ops[n].kind == OP_WRITE && the_case.config_ops[n].addr == REG_LBIST)
          written = the_case.config_ops[n].data;
      end
      return written;
    endfunction

    // LBIST.hold: reset value, every k written and read back, a write refused
    // while the session runs and taken after it
    task lbist_hold_register(int event_offset);
      logic [31:0] written;
      logic [31:0] value;
      written = lbist_written(the_case);
      jtag.run_op('{kind: OP_READ, addr: REG_LBIST, data: 32'h0, mask: LBIST_HOLD_MASK});
      for (int k = 0; k < 4; k++) begin
        value = written & ~LBIST_HOLD_MASK | 32'(k) << LBIST_HOLD_LSB;
        jtag.run_op('{kind: OP_WRITE, addr: REG_LBIST, data: value, mask: '0});
        jtag.run_op('{kind: OP_READ, addr: REG_LBIST, data: value, mask: '1});
      end
      run_session(the_case, event_offset, "lbist_hold");
      value = written ^ 32'(1) << LBIST_HOLD_LSB;
      jtag.run_op('{kind: OP_WRITE, addr: REG_LBIST, data: value, mask: '0});
      jtag.run_op('{kind: OP_READ, addr: REG_LBIST, data: value, mask: '1});
    endtask

    task lbist_hold_in_session(lnl_tb_case the_case);
      logic [31:0] written;
      written = lbist_written(the_case);
      jtag.run_op('{kind: OP_REFUSED, addr: REG_LBIST, data: written ^ 32'(1) << LBIST_HOLD_LSB,
                  mask: 32'h0});
      jtag.run_op('{kind: OP_READ, addr: REG_LBIST, data: written, mask: '1});
    endtask

    // Locked and read-only writes are answered with an error while the session runs
    task access_during_session();
      logic [31:0] polarity;
      polarity = the_case.chain_polarity[31:0];
      jtag.run_op('{kind: OP_READ, addr: 12'h002, data: 32'h2, mask: 32'h7});
      jtag.run_op('{kind: OP_REFUSED, addr: 12'h009, data: 32'h0808, mask: 32'h0});
      if (polarity != '0) begin
        jtag.run_op('{kind: OP_REFUSED, addr: REG_CHAIN_POLARITY, data: ~polarity, mask: 32'h0
                    });
      end
      jtag.run_op('{kind: OP_REFUSED, addr: 12'h000, data: 32'h0, mask: 32'h0});
      jtag.run_op('{kind: OP_REFUSED, addr: 12'h003, data: 32'h0, mask: 32'h0});
      jtag.run_op('{kind: OP_READ, addr: 12'h009, data: 32'h0, mask: 32'h0});
      if (polarity != '0) begin
        jtag.run_op('{kind: OP_READ, addr: REG_CHAIN_POLARITY, data: polarity, mask: '1});
      end
      if (the_case.tp_written) locked_test_points();
    endtask

    // TP_TABLE and TP_CTRL are locked like the static mask, and the session's
    // tp_enable events are checked on as before
    task locked_test_points();
      logic [3:0] phases;
      phases = the_case.tp_ctrl[3:0];
      if (phases == 0) phases = 1;
      if (phases > TP_ENTRIES) phases = 4'(TP_ENTRIES);
      for (int entry = 0; entry < TP_ENTRIES; entry++) begin
        jtag.run_op('{kind: OP_REFUSED, addr: REG_TP_TABLE + 12'(entry),
                    data: ~the_case.tp_table[entry], mask: 32'h0});
      end
      jtag.run_op('{kind: OP_REFUSED, addr: REG_TP_CTRL, data: phases == 1 ? 32'h2 : 32'h1,
                  mask: 32'h0});
      for (int entry = 0; entry < TP_ENTRIES; entry++) begin
        jtag.run_op('{kind: OP_READ, addr: REG_TP_TABLE + 12'(entry),
                    data: the_case.tp_table[entry], mask: '1});
      end
      jtag.run_op('{kind: OP_READ, addr: REG_TP_CTRL, data: 32'(phases), mask: '1});
    endtask

    // A request handed to the core completes there although trst_n resets the TAP at once
    task reset_during_request();
      logic [31:0] value;
      bit seen;
      value = 32'h5A3C_96E1;
      jtag.shift_request_to_pause({value, 12'h0A7, 1'b1, 1'b1});
      jtag.step(1'b1, 1'b0, seen);
      jtag.step(1'b1, 1'b0, seen);
      jtag.step(1'b0, 1'b0, seen);
      jtag.reset_trst(1);
      expect_idcode("in the first tck cycle after the TAP reset");
      jtag.run_op('{kind: OP_READ, addr: 12'h0A7, data: value, mask: 32'hFFFF_FFFF});
    endtask

    // Clear status after a stopped session: done, the error code and the counters
    task clear_status();
      jtag.run_op('{kind: OP_WRITE, addr: 12'h001, data: 32'h4, mask: 32'h0});
      jtag.run_op('{kind: OP_READ, addr: 12'h002, data: 32'h0, mask: 32'hF1C});
      foreach (CLEARED_COUNTERS[n]) begin
        jtag.run_op('{kind: OP_READ, addr: CLEARED_COUNTERS[n], data: 32'h0, mask: '1});
      end
    endtask

    // The signature-match bits of STATUS that the case's final checks read,
    // and which of them they check
    function void final_match(lnl_tb_case ended, output logic [31:0] match,
                              output logic [31:0] checked);
      match   = '0;
      checked = '0;
      foreach (ended.final_ops[n]) begin
        if (ended.final_ops[n].kind == OP_READ && ended.final_ops[n].addr == REG_STATUS) begin
          checked = ended.final_ops[n].mask & STATUS_MATCH;
          match   = ended.final_ops[n].data & checked;
        end
      end
    endfunction

    // CTRL.start after an ended session and CTRL.abort while the core is still
    // armed, some 20 cycles before the phase-2 cycle that compares the sync word.
    // The core must report done with error 6 and neither pass nor fail, keep
    // the match bits of the ended session, and start nothing on the sync word.
    task abort_while_armed(lnl_tb_case ended, bit clear_first);
      logic [31:0] match;
      logic [31:0] checked;
      logic [31:0] status_mask;
      int abort_cycle;
      int tick;
      final_match(ended, match, checked);
      if (checked == '0) begin
        $fatal(1, "TEST FAILED: %s reads no signature-match bit after its session",
               ended.directory);
      end
      status_mask = ~(STATUS_MATCH & ~checked);
      session_checks = 1'b0;
      active_case = null;
      start_cycle = -1;
      sync_tick = -1;
      free_running_checks = 1'b1;
      if (clear_first) begin
        clear_status();
        jtag.run_op('{kind: OP_READ, addr: REG_STATUS, data: match, mask: status_mask});
      end
      jtag.run_op('{kind: OP_WRITE, addr: REG_CTRL, data: CTRL_START, mask: '0});
      jtag.run_op('{kind: OP_READ, addr: REG_STATUS, data: 32'h1, mask: STATUS_ARMED_RUNNING});

      abort_cycle = pins.cycle + ARMED_ABORT_DELAY;
      tick = (abort_cycle + ARMED_ABORT_LEAD) / 4;
      sync_tick = tick;
      $display("abort while armed in cycle %0d, sync word on tick %0d, compared in cycle %0d",
               abort_cycle, tick, 4 * tick + 3);
      jtag.run_timed_op('{kind: OP_WRITE, addr: REG_CTRL, data: CTRL_ABORT, mask: '0},
                        abort_cycle);
      wait_cycle(4 * tick + 4 + END_MARGIN_CYCLES);
      jtag.run_op('{kind: OP_READ, addr: REG_STATUS,
                  data: STATUS_DONE | ERROR_ABORT << ERROR_CODE_LSB | match, mask: status_mask});
      sync_tick = -1;
    endtask

    // FAIL_LOG0, FAIL_LOG1 and FAIL_LOG_STATUS of an empty log after a core reset
    task check_empty_log(string when);
      $display("failure log read %s", when);
      jtag.run_op('{kind: OP_READ, addr: REG_FAIL_LOG_STATUS, data: 32'h0, mask: '1});
      jtag.run_op('{kind: OP_READ, addr: REG_FAIL_LOG0, data: 32'h0, mask: '1});
      jtag.run_op('{kind: OP_READ, addr: REG_FAIL_LOG1, data: 32'h0, mask: '1});
    endtask

    // A core reset right after Update-DR drops the request, so busy must clear
    task core_reset_during_request();
      logic [63:0] out;
      bit seen;
      jtag.shift_request_to_pause({32'h1234_5678, 12'h0A6, 1'b1, 1'b1});
      jtag.step(1'b1, 1'b0, seen);
      jtag.step(1'b1, 1'b0, seen);
      session_checks = 1'b0;
      free_running_checks = 1'b0;
      pins.rst_n = 1'b0;
      jtag.step(1'b0, 1'b0, seen);
      repeat (RESET_CYCLES) @(posedge pins.clk);
      @(negedge pins.clk);
      pins.rst_n = 1'b1;
      for (int poll = 0;; poll++) begin
        jtag.dr_scan(REG_DR_W, '0, out);
        if (!out[0]) break;
        if (poll == 20) begin
          fail("request cut by a core reset still busy after 20 polls");
          break;
        end
      end
    endtask

    // Fail status and the one log entry of the planted fault; timing is unchanged
    task check_fault_status();
      logic [15:0] mismatch;
      int logged;
      int first_shift;
      mismatch = compact_column(fault_chain) & fault_enable;
      logged = fault_logged ? fault_count : 0;
      first_shift = fault_shift < 0 ? 0 : fault_shift;
      foreach (the_case.final_ops[n]) begin
        if (the_case.final_ops[n].addr inside {12'h004, 12'h005, 12'h006, 12'h007, 12'h00B}) begin
          jtag.run_op(the_case.final_ops[n]);
        end
      end
      jtag.run_op('{kind: OP_POLL, addr: 12'h002, data: 32'h4, mask: 32'h4});
      jtag.run_op('{kind: OP_READ, addr: 12'h002, data: 32'h14, mask: 32'h2F1C});
      jtag.run_op('{kind: OP_READ, addr: 12'h032,
                  data: {
                    16'(logged > 16 ? logged - 16 : 0),
                    7'd0,
                    1'(logged > 16),
                    3'd0,
                    5'(logged > 16 ? 16 : logged)
                  },
                  mask: 32'hFFFF_011F});
      if (logged > 0) begin
        jtag.run_op('{kind: OP_READ, addr: 12'h030,
                    data: {1'b1, 5'd0, 10'(first_shift), mismatch}, mask: 32'h83FF_FFFF});
        jtag.run_op('{kind: OP_READ, addr: 12'h031, data: 32'(fault_pattern), mask: 32'hFFFF});
      end
      if (logged > 1) begin
        jtag.run_op('{kind: OP_WRITE, addr: 12'h001, data: 32'h8, mask: 32'h0});
        jtag.run_op('{kind: OP_READ, addr: 12'h030,
                    data: {1'b1, 5'd0, 10'(first_shift + 1), mismatch}, mask: 32'h83FF_FFFF});
        jtag.run_op('{kind: OP_READ, addr: 12'h032, data: 32'(logged > 16 ? 15 : logged - 1),
                    mask: 32'h1F});
      end
    endtask

    // Sync words in the first ticks after a reset must start nothing
    task sync_after_reset();
      active_case = null;
      sync_tick = 0;
      free_running_checks = 1'b1;
      wait_cycle(12);
      sync_tick = -1;
    endtask

    // Reset values of the status, the profile bank and, when the case wrote
    // them, CHAIN_POLARITY and the test-point registers after a core reset
    task check_reset_values();
      jtag.run_op('{kind: OP_READ, addr: 12'h002, data: 32'h0, mask: 32'hFFFF_FFFF});
      jtag.run_op('{kind: OP_READ, addr: 12'h041, data: 32'h0, mask: 32'h3});
      jtag.run_op('{kind: OP_READ, addr: REG_TP_STATUS, data: 32'h0, mask: 32'hFFFF_FFFF});
      if (the_case.tp_written) begin
        for (int entry = 0; entry < TP_ENTRIES; entry++) begin
          jtag.run_op('{kind: OP_READ, addr: REG_TP_TABLE + 12'(entry), data: 32'h0,
                      mask: 32'hFFFF_FFFF});
        end
        jtag.run_op('{kind: OP_READ, addr: REG_TP_CTRL, data: 32'h1, mask: 32'hFFFF_FFFF});
      end
      if (the_case.chain_polarity != '0) begin
        for (int word = 0; word < POLARITY_WORDS; word++) begin
          jtag.run_op('{kind: OP_READ, addr: REG_CHAIN_POLARITY + 12'(word), data: 32'h0,
                      mask: 32'hFFFF_FFFF});
        end
      end
    endtask

    task run(string scenario, int event_offset);
      power_up();
      case (scenario)
        "normal": run_session(the_case, -1, "");
        "core_reset": begin
          run_session(the_case, event_offset, "core");
          core_reset();
          check_reset_values();
          run_session(next_case, -1, "");
        end
        "tap_reset_trst": run_session(the_case, event_offset, "trst");
        "tap_reset_tms": run_session(the_case, event_offset, "tms");
        "access_in_session": run_session(the_case, event_offset, "access");
        "abort_and_restart": begin
          if (the_case.timed_ops.size() == 0)
            $fatal(1, "TEST FAILED: the abort case places no abort");
          run_session(the_case, -1, "");
          clear_status();
          run_session(next_case, -1, "");
        end
        "core_reset_in_request": begin
          core_reset_during_request();
          sync_after_reset();
          run_session(next_case, -1, "");
        end
        "tap_reset_in_request": run_session(the_case, event_offset, "request");
        "two_sessions": begin
          run_session(the_case, -1, "");
          run_session(next_case, -1, "");
        end
        // Q may change between sessions, so each case brings its own stage count
        "three_sessions": begin
          if (third_case == null) $fatal(1, "TEST FAILED: three_sessions needs +third_case=DIR");
          run_session(the_case, -1, "");
          run_session(next_case, -1, "");
          run_session(third_case, -1, "");
        end
        "abort_while_armed", "clear_then_abort_while_armed": begin
          bit clear_first;
          clear_first = scenario == "clear_then_abort_while_armed";
          run_session(the_case, -1, "");
          abort_while_armed(the_case, clear_first);
          run_session(next_case, -1, "");
          if (third_case != null) begin
            abort_while_armed(next_case, clear_first);
            run_session(third_case, -1, "");
          end
        end
        "empty_fail_log": begin
          check_empty_log("after the power-up reset");
          run_session(the_case, -1, "");
          core_reset();
          check_reset_values();
          check_empty_log("after a core reset that ends a logging session");
          run_session(next_case, -1, "");
        end
        "restart_after_done": restart_after_done();
        "lbist_hold_register": lbist_hold_register(event_offset);
        "hold_write_after_done": hold_write_after_done();
        "reset_access": begin
          core_reset();
          jtag.run_op('{kind: OP_READ, addr: 12'h000, data: BLOCK_ID, mask: 32'hFFFF_FFFF});
          run_session(the_case, -1, "");
        end
        default: $fatal(1, "TEST FAILED: unknown scenario %s", scenario);
      endcase
    endtask
  endclass

endpackage
