// Core shared by both builds: the pointer loop block (bit window, decoder and
// decode controller), profile tables, command formation, decode queues, slice
// assembler, scan sequencer, capture clocks, compactor, MISR, response checker,
// failure log, session controller and register file. Stream words come in from
// the build's own ingress, and configuration comes in on the register bus from
// the build's own access bridge.
module lnl_core
  import lnl_pkg::*;
#(
    parameter int unsigned WORD_W     = 16,
    parameter int unsigned WORD_LANES = 4,
    // In-field build: starts at once on CTRL.start or start_pulse, maps the
    // stream and interrupt registers
    parameter bit          INFIELD    = 1'b0
) (
    input logic clk,
    input logic rst,

    // Stream ingress and session broadcast
          lnl_word_if.sink       words,
          lnl_session_if.control session,
    input logic                  sync_hit,
    input logic                  start_pulse,

    // Stream reader of the in-field build
    output lnl_stream_cfg_t    stream_cfg,
    input  lnl_reader_status_t reader_status,
    input  logic               stream_error_valid,
    input  lnl_error_e         stream_error_code,
    output logic               decoder_starved,

    // Register bus, interrupt and safety-manager view
           lnl_reg_if.device        bus,
    output logic                    irq,
    output logic                    busy,
    output logic                    done,
    output logic                    pass,
    output logic                    fail,
    output lnl_error_e              error,
    output logic             [63:0] cycles,

    // Partition and responses
    output logic [ LNL_CHAINS-1:0] scan_in,
    input  logic [ LNL_CHAINS-1:0] scan_out,
    output logic                   scan_enable,
    output logic [LNL_DOMAINS-1:0] domain_clk,
    output logic [LNL_OUTPUTS-1:0] chan_out,
    output logic [LNL_TP_GROUPS-1:0] tp_enable
);

  lnl_session_if broadcast ();
  lnl_profile_if prof ();
  lnl_profile_cfg_if prof_cfg ();
  lnl_cmd_if commands ();
  lnl_record_if rec ();
  lnl_expect_if expect_q ();
  lnl_slice_if slice ();
  lnl_capture_if cap ();
  lnl_unload_if unload ();
  lnl_resp_if resp ();
  lnl_tp_if tp ();

  lnl_cfg_t                         cfg;
  lnl_status_t                      status;
  logic                             start_req;
  logic                             start_allowed;
  logic                             abort_req;
  logic                             clear_req;
  logic                             fail_log_pop;

  logic                             decode_error;
  lnl_error_e                       decode_error_code;
  logic                             shift_tick;
  logic                             stall_tick;
  logic                             response_fail;
  logic                             log_push;
  lnl_fail_entry_t                  log_entry;

  logic            [LNL_LFSR_W-1:0] signature;

  if ((INFIELD && (WORD_W != LNL_WINDOW_VIEW || WORD_LANES != 1)) ||
      (!INFIELD && (WORD_W != LNL_CHANNELS || WORD_LANES != LNL_WORD_LANES_MAX)))
      begin : g_word_check
    $error(
        "lnl_core: the tester build takes four 16-bit lanes, the in-field build one 64-bit lane"
    );
  end

  // Pointer loop, one block per build
  logic        [ LNL_WINDOW_VIEW-1:0] word_data;
  lnl_stage_t                         stage;
  logic                               rec_push;
  lnl_record_t                        rec_data;
  logic                               header_accept;
  logic                               expect_push;
  logic        [ LNL_EXPECT_BITS-1:0] expect_data;
  logic        [   LNL_CMD_CNT_W-1:0] loop_cmd_count;
  logic        [   LNL_REC_CNT_W-1:0] loop_rec_count;
  logic        [LNL_EXPECT_CNT_W-1:0] loop_expect_count;
  logic        [     LNL_ERROR_W-1:0] loop_error_code;

  assign word_data = words.data;

  if (INFIELD) begin : g_loop_infield
    lnl_decode_loop_infield u_decode_loop (
        .clk              (clk),
        .rst              (rst),
        .start            (broadcast.start),
        .stop             (broadcast.stop),
        .lbist_patterns   (broadcast.lbist_patterns),
        .static_mask      (cfg.static_mask),
        .word_data        (word_data),
        .word_avail       (words.avail),
        .word_room        (words.room),
        .starved          (decoder_starved),
        .profile_source   (prof.loop_source),
        .profile_activated(prof.activated),
        .swap_ok          (prof.swap_ok),
        .swap_req         (prof.swap_req),
        .stage            (stage),
        .rec_push         (rec_push),
        .rec_data         (rec_data),
        .header_accept    (header_accept),
        .expect_push      (expect_push),
        .expect_data      (expect_data),
        .cmd_pop          (commands.pop),
        .rec_pop          (rec.pop),
        .expect_pop       (expect_q.pop),
        .cmd_count        (loop_cmd_count),
        .rec_count        (loop_rec_count),
        .expect_count     (loop_expect_count),
        .error_valid      (decode_error),
        .error_code       (loop_error_code)
    );
  end else begin : g_loop_tester
    lnl_decode_loop_tester u_decode_loop (
        .clk              (clk),
        .rst              (rst),
        .start            (broadcast.start),
        .stop             (broadcast.stop),
        .lbist_patterns   (broadcast.lbist_patterns),
        .static_mask      (cfg.static_mask),
        .word_data        (word_data),
        .word_avail       (words.avail),
        .word_room        (words.room),
        .profile_source   (prof.loop_source),
        .profile_activated(prof.activated),
        .swap_ok          (prof.swap_ok),
        .swap_req         (prof.swap_req),
        .stage            (stage),
        .rec_push         (rec_push),
        .rec_data         (rec_data),
        .header_accept    (header_accept),
        .expect_push      (expect_push),
        .expect_data      (expect_data),
        .cmd_pop          (commands.pop),
        .rec_pop          (rec.pop),
        .expect_pop       (expect_q.pop),
        .cmd_count        (loop_cmd_count),
        .rec_count        (loop_rec_count),
        .expect_count     (loop_expect_count),
        .error_valid      (decode_error),
        .error_code       (loop_error_code)
    );

    // The tester build has no underrun, so nothing reads the window's starved flag
    assign decoder_starved = 1'b0;
  end

  assign decode_error_code = lnl_error_e'(loop_error_code);

  lnl_profile_tables u_profile_tables (
      .clk    (clk),
      .rst    (rst),
      .session(broadcast),
      .cfg    (prof_cfg),
      .prof   (prof)
  );

  // Command formation and the decode queues
  logic                            cmd_push;
  lnl_cmd_t                        cmd_data;
  logic                            literal_push;
  logic     [LNL_CLUSTER_BITS-1:0] literal_data;
  logic     [   LNL_CMD_CNT_W-1:0] queue_cmd_count;
  logic     [   LNL_REC_CNT_W-1:0] queue_rec_count;
  logic     [LNL_EXPECT_CNT_W-1:0] queue_expect_count;

  lnl_command_former u_command_former (
      .clk         (clk),
      .rst         (rst),
      .stage       (stage),
      .prof        (prof),
      .cmd_push    (cmd_push),
      .cmd_data    (cmd_data),
      .literal_push(literal_push),
      .literal_data(literal_data)
  );

  lnl_decode_queues u_decode_queues (
      .clk            (clk),
      .rst            (rst),
      .clear          (broadcast.start),
      .cmd_push       (cmd_push),
      .cmd_data       (cmd_data),
      .literal_push   (literal_push),
      .literal_data   (literal_data),
      .cmd_count      (queue_cmd_count),
      .rec_push       (rec_push),
      .rec_data       (rec_data),
      .rec_count      (queue_rec_count),
      .expect_push    (expect_push),
      .expect_data    (expect_data),
      .expect_count   (queue_expect_count),
      .header_accept  (header_accept),
      .active_geometry(prof.active.geometry),
      .cmd            (commands),
      .rec            (rec),
      .expect_q       (expect_q)
  );

  // Slices and scan
  lnl_slice_assembler u_slice_assembler (
      .clk    (clk),
      .rst    (rst),
      .session(broadcast),
      .cfg    (cfg),
      .cmd    (commands),
      .slice  (slice)
  );

  lnl_scan_sequencer u_scan_sequencer (
      .clk        (clk),
      .rst        (rst),
      .session    (broadcast),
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

  lnl_test_points u_test_points (
      .clk      (clk),
      .rst      (rst),
      .session  (broadcast),
      .tp       (tp),
      .tp_table (cfg.tp_table),
      .tp_phases(cfg.tp_phases),
      .tp_enable(tp_enable),
      .status   (status.tp)
  );

  lnl_capture_clock u_capture_clock (
      .clk       (clk),
      .rst       (rst),
      .cap       (cap),
      .domain_clk(domain_clk)
  );

  // Responses
  lnl_xmask_compactor u_xmask_compactor (
      .clk     (clk),
      .rst     (rst),
      .scan_out(scan_out),
      .unload  (unload),
      .resp    (resp),
      .chan_out(chan_out)
  );

  lnl_misr u_misr (
      .clk      (clk),
      .rst      (rst),
      .clear    (session.start),
      .resp     (resp),
      .signature(signature)
  );

  lnl_response_checker u_response_checker (
      .clk          (clk),
      .rst          (rst),
      .session      (broadcast),
      .resp         (resp),
      .log_push     (log_push),
      .log_entry    (log_entry),
      .response_fail(response_fail)
  );

  lnl_fail_log u_fail_log (
      .clk       (clk),
      .rst       (rst),
      .clear     (session.start),
      .push      (log_push),
      .push_entry(log_entry),
      .pop       (fail_log_pop),
      .valid     (status.fail_log_valid),
      .head      (status.fail_log_head),
      .count     (status.fail_log_count),
      .overflow  (status.fail_log_overflow),
      .dropped   (status.fail_log_dropped)
  );

  // Session and registers
  lnl_session_controller #(
      .INFIELD(INFIELD)
  ) u_session_controller (
      .clk               (clk),
      .rst               (rst),
      .session           (broadcast),
      .start_req         (start_req),
      .start_pulse       (start_pulse),
      .start_allowed     (start_allowed),
      .abort_req         (abort_req),
      .clear_req         (clear_req),
      .cfg               (cfg),
      .active_geometry   (prof.active.geometry),
      .sync_hit          (sync_hit),
      .error_valid       (decode_error),
      .error_code        (decode_error_code),
      .stream_error_valid(stream_error_valid),
      .stream_error_code (stream_error_code),
      .reader_draining   (reader_status.draining),
      .shift_tick        (shift_tick),
      .stall_tick        (stall_tick),
      .resp              (resp),
      .misr              (signature),
      .response_fail     (response_fail),
      .armed             (status.armed),
      .running           (status.running),
      .busy              (busy),
      .done              (status.done),
      .pass              (status.pass),
      .fail              (status.fail),
      .error             (status.error),
      .lbist_match       (status.lbist_match),
      .final_match       (status.final_match),
      .cycles            (status.cycles),
      .patterns          (status.patterns),
      .stalls            (status.stalls),
      .shifts            (status.shifts),
      .lbist_misr        (status.lbist_misr)
  );

  assign status.misr = signature;

  lnl_regfile #(
      .INFIELD(INFIELD)
  ) u_regfile (
      .clk          (clk),
      .rst          (rst),
      .bus          (bus),
      .prof_cfg     (prof_cfg),
      .cfg          (cfg),
      .status       (status),
      .stream_cfg   (stream_cfg),
      .reader_status(reader_status),
      .start_pin    (start_pulse),
      .start_allowed(start_allowed),
      .start_req    (start_req),
      .abort_req    (abort_req),
      .clear_req    (clear_req),
      .fail_log_pop (fail_log_pop),
      .irq          (irq)
  );

  // The units read the core's own broadcast, and the top's ingress sees a copy
  assign session.phase = broadcast.phase;
  assign session.armed = broadcast.armed;
  assign session.start = broadcast.start;
  assign session.running = broadcast.running;
  assign session.halt = broadcast.halt;
  assign session.stop = broadcast.stop;
  assign session.ended = broadcast.ended;
  assign session.lbist_active = broadcast.lbist_active;
  assign session.lbist_patterns = broadcast.lbist_patterns;
  assign session.lbist_only = broadcast.lbist_only;
  assign session.lbist_geometry = broadcast.lbist_geometry;

  // Safety-manager view
  assign done = status.done;
  assign pass = status.pass;
  assign fail = status.fail;
  assign error = status.error;
  assign cycles = status.cycles;

endmodule
