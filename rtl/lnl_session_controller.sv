// Session controller. It runs the tick phase counter, arms on CTRL.start and
// starts the session on the phase-3 cycle after a sync hit. The first error
// stops the session, and the golden compares read the MISR two cycles after
// their unload shift. Done waits until the stream reader holds no beat, so a
// retried session never takes stale data.
module lnl_session_controller
  import lnl_pkg::*;
#(
    localparam int unsigned CYCLES_W  = 64,
    localparam int unsigned COUNTER_W = 32
) (
    input  logic                                   clk,
    input  logic                                   rst,
           lnl_session_if.control                  session,
    // Register file strobes and configuration
    input  logic                                   start_req,
    input  logic                                   abort_req,
    input  logic                                   clear_req,
    // Only the watchdog, pattern count and golden values are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  lnl_cfg_t                               cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lnl_geometry_t                          active_geometry,
    // Unit events
    input  logic                                   sync_hit,
    input  logic                                   error_valid,
    input  lnl_error_e                             error_code,
    input  logic                                   reader_idle,
    input  logic                                   shift_tick,
    input  logic                                   stall_tick,
    input  logic                                   pattern_end,
           lnl_resp_if.sink                        resp,
    input  logic                  [LNL_LFSR_W-1:0] misr,
    input  logic                                   response_fail,
    // Status
    output logic                                   armed,
    output logic                                   running,
    output logic                                   done,
    output logic                                   pass,
    output logic                                   fail,
    output lnl_error_e                             error,
    output logic                                   lbist_match,
    output logic                                   final_match,
    output logic                  [  CYCLES_W-1:0] cycles,
    output logic                  [ COUNTER_W-1:0] patterns,
    output logic                  [ COUNTER_W-1:0] stalls,
    output logic                  [ COUNTER_W-1:0] shifts,
    output logic                  [LNL_LFSR_W-1:0] lbist_misr
);

  typedef enum logic [2:0] {
    SESSION_IDLE     = 3'd0,
    SESSION_ARMED    = 3'd1,
    SESSION_START    = 3'd2,
    SESSION_RUNNING  = 3'd3,
    SESSION_STOPPING = 3'd4,
    SESSION_DRAINING = 3'd5
  } session_state_e;

  session_state_e                   state;
  session_state_e                   state_next;
  logic           [LNL_PHASE_W-1:0] phase;
  logic                             in_session;
  logic                             no_session;
  logic                             arm;
  logic                             decode_error;
  logic                             timeout;
  logic                             abort_error;
  logic                             error_now;
  lnl_error_e                       error_now_code;
  lnl_error_e                       stop_code;
  logic                             stop;
  logic                             lbist_check;
  logic                             final_check;
  logic                             final_compare;
  logic                             final_equal;
  logic                             lbist_ok;
  logic                             verdict_pass;
  logic                             result_pass;
  logic                             result_final_match;
  logic                             finish_pass;
  logic                             finish_error;
  logic                             lbist_active;
  logic           [           15:0] lbist_patterns;
  lnl_geometry_t                    lbist_geometry;

  // Phase counter
  always_ff @(posedge clk) begin
    if (rst) begin
      phase <= '0;
    end else begin
      phase <= phase + 1'b1;
    end
  end

  // Errors, first one wins
  assign in_session = (state == SESSION_START) || (state == SESSION_RUNNING);
  assign no_session = (state == SESSION_IDLE) || (state == SESSION_ARMED);
  assign arm = (state == SESSION_IDLE) && start_req;
  assign decode_error = in_session && error_valid;
  assign timeout = (state == SESSION_RUNNING) && (cfg.watchdog != '0) &&
      (cycles == CYCLES_W'(cfg.watchdog));
  assign abort_error = abort_req && (in_session || (state == SESSION_ARMED));
  assign error_now = decode_error || timeout || abort_error;
  assign error_now_code = decode_error ? error_code : (timeout ? LNL_ERR_TIMEOUT : LNL_ERR_ABORT);

  // Golden compares. A final compare in the cycle of an error is dropped,
  // because the error already decides the outcome of the session.
  assign final_compare = (state == SESSION_RUNNING) && final_check && !error_now;
  assign final_equal = (misr == cfg.golden_final);
  assign lbist_ok = (lbist_patterns == '0) || lbist_match;
  assign verdict_pass = final_equal && lbist_ok && !response_fail;

  // Done rises once the reader holds no beat
  assign finish_pass = (final_compare && reader_idle) ||
      ((state == SESSION_DRAINING) && reader_idle);
  assign finish_error = (state == SESSION_STOPPING) && reader_idle;

  always_comb begin
    state_next = state;
    unique case (state)
      SESSION_IDLE: begin
        if (start_req) begin
          state_next = SESSION_ARMED;
        end
      end
      SESSION_ARMED: begin
        if (abort_req) begin
          state_next = SESSION_STOPPING;
        end else if (sync_hit && (phase == LNL_PHASE_PULSE)) begin
          state_next = SESSION_START;
        end
      end
      SESSION_START: begin
        state_next = error_now ? SESSION_STOPPING : SESSION_RUNNING;
      end
      SESSION_RUNNING: begin
        if (error_now) begin
          state_next = SESSION_STOPPING;
        end else if (final_check) begin
          state_next = reader_idle ? SESSION_IDLE : SESSION_DRAINING;
        end
      end
      SESSION_STOPPING, SESSION_DRAINING: begin
        if (reader_idle) begin
          state_next = SESSION_IDLE;
        end
      end
      default: begin
        state_next = SESSION_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      state <= SESSION_IDLE;
    end else begin
      state <= state_next;
    end
  end

  // Stop and its error code
  always_ff @(posedge clk) begin
    if (rst) begin
      stop      <= 1'b0;
      stop_code <= LNL_ERR_NONE;
    end else if (arm) begin
      stop      <= 1'b0;
      stop_code <= LNL_ERR_NONE;
    end else if (error_now) begin
      stop      <= 1'b1;
      stop_code <= error_now_code;
    end
  end

  // Compare strobes, two cycles after the unload shift pulse
  always_ff @(posedge clk) begin
    if (rst) begin
      lbist_check <= 1'b0;
      final_check <= 1'b0;
    end else begin
      lbist_check <= resp.valid && resp.lbist_end && (state == SESSION_RUNNING);
      final_check <= resp.valid && resp.final_shift && (state == SESSION_RUNNING);
    end
  end

  // Session settings
  always_ff @(posedge clk) begin
    if (rst) begin
      lbist_patterns <= '0;
      lbist_geometry <= '0;
      lbist_active   <= 1'b0;
    end else begin
      if (arm) begin
        lbist_patterns <= cfg.lbist_patterns;
      end
      if (state == SESSION_START) begin
        lbist_geometry <= active_geometry;
      end
      if (state == SESSION_START) begin
        lbist_active <= (lbist_patterns != '0);
      end else if (lbist_check || !in_session) begin
        lbist_active <= 1'b0;
      end
    end
  end

  // Verdict held while the reader drains
  always_ff @(posedge clk) begin
    if (rst) begin
      result_pass        <= 1'b0;
      result_final_match <= 1'b0;
    end else if (final_compare) begin
      result_pass        <= verdict_pass;
      result_final_match <= final_equal;
    end
  end

  // Outcome
  always_ff @(posedge clk) begin
    if (rst) begin
      done        <= 1'b0;
      pass        <= 1'b0;
      fail        <= 1'b0;
      error       <= LNL_ERR_NONE;
      lbist_match <= 1'b0;
      final_match <= 1'b0;
      lbist_misr  <= '0;
    end else if (state == SESSION_START) begin
      done        <= 1'b0;
      pass        <= 1'b0;
      fail        <= 1'b0;
      error       <= LNL_ERR_NONE;
      lbist_match <= 1'b0;
      final_match <= 1'b0;
      lbist_misr  <= '0;
    end else begin
      if (clear_req && no_session) begin
        done  <= 1'b0;
        pass  <= 1'b0;
        fail  <= 1'b0;
        error <= LNL_ERR_NONE;
      end
      if ((state == SESSION_RUNNING) && lbist_check) begin
        lbist_misr  <= misr;
        lbist_match <= (misr == cfg.golden_lbist);
      end
      if (finish_pass) begin
        done        <= 1'b1;
        final_match <= final_compare ? final_equal : result_final_match;
        pass        <= final_compare ? verdict_pass : result_pass;
        fail        <= final_compare ? !verdict_pass : !result_pass;
      end
      if (finish_error) begin
        done  <= 1'b1;
        error <= stop_code;
      end
    end
  end

  // Counters
  always_ff @(posedge clk) begin
    if (rst) begin
      cycles   <= '0;
      patterns <= '0;
      stalls   <= '0;
      shifts   <= '0;
    end else if (state == SESSION_START) begin
      cycles   <= CYCLES_W'(1);
      patterns <= '0;
      stalls   <= '0;
      shifts   <= '0;
    end else if (clear_req && no_session) begin
      cycles   <= '0;
      patterns <= '0;
      stalls   <= '0;
      shifts   <= '0;
    end else if (state == SESSION_RUNNING) begin
      if (state_next == SESSION_RUNNING) begin
        cycles <= cycles + 1'b1;
      end
      if (pattern_end) begin
        patterns <= patterns + 1'b1;
      end
      if (stall_tick) begin
        stalls <= stalls + 1'b1;
      end
      if (shift_tick) begin
        shifts <= shifts + 1'b1;
      end
    end
  end

  // Status and broadcast
  assign armed = (state == SESSION_ARMED) || (state == SESSION_START);
  assign running = (state == SESSION_RUNNING) || (state == SESSION_STOPPING) ||
      (state == SESSION_DRAINING);

  assign session.phase = phase;
  assign session.armed = armed;
  assign session.start = (state == SESSION_START);
  assign session.running = running;
  assign session.stop = stop;
  assign session.lbist_active = lbist_active;
  assign session.lbist_patterns = lbist_patterns;
  assign session.lbist_geometry = lbist_geometry;

endmodule
