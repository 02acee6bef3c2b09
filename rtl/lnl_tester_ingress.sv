// Tester channel deserializer. We register the channels once a tick, look for
// the sync word while the session is armed, and bank every tick of a running
// session in the 128-word stream FIFO while it has room. A tick that finds the
// FIFO full is dropped, which the reference model predicts.
module lnl_tester_ingress
  import lnl_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst,
    input  logic               [LNL_CHANNELS-1:0] chan_in,
           lnl_session_if.unit                    session,
    output logic                                  sync_hit,
    output logic                                  taken,
    output logic                                  dropped,
           lnl_word_if.source                     words
);

  localparam int unsigned FIFO_ADDR_W = $clog2(LNL_STREAM_FIFO_DEPTH);
  localparam int unsigned FIFO_COUNT_W = $clog2(LNL_STREAM_FIFO_DEPTH + 1);

  logic                    sample_phase;
  logic                    word_phase;
  logic [LNL_CHANNELS-1:0] channel_word;
  logic                    sampled;
  logic                    stream_open;
  logic                    tick_word;

  logic                    fifo_push;
  logic                    fifo_pop;
  logic                    fifo_empty;
  logic                    fifo_full;
  // Count and write pointer are only observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic [ FIFO_ADDR_W-1:0] fifo_write_ptr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sample_phase = (session.phase == LNL_PHASE_SAMPLE);
  assign word_phase   = (session.phase == LNL_PHASE_PULSE);

  // Channel register
  always_ff @(posedge clk) begin
    if (!rst && sample_phase) begin
      channel_word <= chan_in;
    end
  end

  // The word register holds no data until the first sample after reset
  always_ff @(posedge clk) begin
    if (rst) begin
      sampled <= 1'b0;
    end else if (sample_phase) begin
      sampled <= 1'b1;
    end
  end

  assign tick_word = !rst && word_phase && sampled;

  // Sync detection
  assign sync_hit = tick_word && session.armed && !session.running &&
      (channel_word == LNL_SYNC_WORD);

  // Stream FIFO write
  assign stream_open = session.running && !session.stop;
  assign fifo_push = stream_open && tick_word && !fifo_full;
  assign taken = fifo_push;
  assign dropped = stream_open && tick_word && fifo_full;

  lnl_fifo #(
      .WIDTH(LNL_CHANNELS),
      .DEPTH(LNL_STREAM_FIFO_DEPTH)
  ) u_stream_fifo (
      .clk      (clk),
      .rst      (rst),
      .clear    (session.start),
      .push     (fifo_push),
      .push_data(channel_word),
      .pop      (fifo_pop),
      .head     (words.data),
      .empty    (fifo_empty),
      .full     (fifo_full),
      .count    (fifo_count),
      .write_ptr(fifo_write_ptr)
  );

  // Word hand-over
  assign words.valid = !rst && !fifo_empty;
  assign fifo_pop    = words.valid && words.ready;

endmodule
