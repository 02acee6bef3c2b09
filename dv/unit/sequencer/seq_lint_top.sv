// Flat-port wrapper of the scan sequencer and the capture clocks, for lint
module seq_lint_top
  import lnl_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst,
    input  logic          [      LNL_PHASE_W-1:0] phase,
    input  logic                                  armed,
    input  logic                                  start,
    input  logic                                  running,
    input  logic                                  halt,
    input  logic                                  stop,
    input  logic                                  lbist_active,
    input  logic          [                 15:0] lbist_patterns,
    input  logic                                  lbist_only,
    input  lnl_geometry_t                         lbist_geometry,
    input  lnl_cfg_t                              cfg,
    input  logic                                  slice_valid,
    input  logic          [       LNL_CHAINS-1:0] slice_data,
    input  logic          [LNL_FILL_CYCLES_W-1:0] slice_fill_cycles,
    output logic                                  slice_take,
    input  logic                                  record_valid,
    input  lnl_record_t                           record,
    output logic                                  record_pop,
    input  logic                                  expect_valid,
    input  logic          [                 31:0] expect_word,
    output logic                                  expect_pop,
    output logic                                  sample,
    output logic          [       LNL_CHAINS-1:0] sample_mask,
    output logic                                  sample_compare,
    output logic                                  sample_diagnose,
    output logic          [       LNL_PASS_W-1:0] sample_pass,
    output logic          [                 31:0] sample_expect,
    output logic          [                 15:0] sample_pattern,
    output logic          [  LNL_SLICE_IDX_W-1:0] sample_slice,
    output logic                                  sample_last,
    output logic                                  sample_lbist_end,
    output logic                                  sample_final,
    output logic                                  tp_load,
    output logic                                  tp_lbist,
    output logic          [                 15:0] tp_pattern,
    output logic          [   LNL_TP_ENTRY_W-1:0] tp_entry,
    output logic                                  tp_flush,
    input  logic          [       LNL_CHAINS-1:0] scan_out,
    output logic          [       LNL_CHAINS-1:0] scan_in,
    output logic                                  scan_enable,
    output logic                                  shift_tick,
    output logic                                  stall_tick,
    output logic          [      LNL_DOMAINS-1:0] domain_clk
);

  lnl_session_if session ();
  lnl_slice_if slice ();
  lnl_record_if rec ();
  lnl_expect_if expect_q ();
  lnl_capture_if cap ();
  lnl_unload_if unload ();
  lnl_tp_if tp ();

  assign session.phase          = phase;
  assign session.armed          = armed;
  assign session.start          = start;
  assign session.running        = running;
  assign session.halt           = halt;
  assign session.stop           = stop;
  assign session.lbist_active   = lbist_active;
  assign session.lbist_patterns = lbist_patterns;
  assign session.lbist_only     = lbist_only;
  assign session.ended          = 1'b0;
  assign session.lbist_geometry = lbist_geometry;
  assign slice.valid            = slice_valid;
  assign slice.data             = slice_data;
  assign slice.fill_cycles      = slice_fill_cycles;
  assign slice_take             = slice.take;
  assign rec.valid              = record_valid;
  assign rec.record             = record;
  assign record_pop             = rec.pop;
  assign expect_q.valid         = expect_valid;
  assign expect_q.word          = expect_word;
  assign expect_pop             = expect_q.pop;
  assign sample                 = unload.sample;
  assign sample_mask            = unload.mask;
  assign sample_compare         = unload.compare;
  assign sample_diagnose        = unload.diagnose;
  assign sample_pass            = unload.pass;
  assign sample_expect          = unload.expect_word;
  assign sample_pattern         = unload.pattern;
  assign sample_slice           = unload.slice;
  assign sample_last            = unload.last_shift;
  assign sample_lbist_end       = unload.lbist_end;
  assign sample_final           = unload.final_shift;
  assign tp_load                = tp.load;
  assign tp_lbist               = tp.lbist;
  assign tp_pattern             = tp.pattern;
  assign tp_entry               = tp.entry;
  assign tp_flush               = tp.flush;

  lnl_scan_sequencer u_sequencer (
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

endmodule
